// Latency checker replaying the decode timeline of the specification.
package vy_latency;
  import vy_pkg::*;
  import vy_tb_pkg::*;

  localparam longint Never = -64'sd1 <<< 40;
  localparam real ClockGhz = 0.425;

  longint t_in = -1;
  longint t_conv = -1;
  longint t_head = -1;
  longint t_iter[NumProfiles] = '{default: -1};
  longint t_tail[NumProfiles] = '{default: -1};

  // Results
  int checked = 0;
  int deviations = 0;
  string skipped = "";

  // Figures: straight-line fits of cycles over iterations, per profile
  typedef struct {
    int  points;
    int  low;
    int  high;
    real sum_x;
    real sum_y;
    real sum_xx;
    real sum_xy;
  } fit_t;

  fit_t idle_fit[NumProfiles];
  fit_t pair_fit[NumProfiles];
  longint pair_bits[int];
  longint pair_cycles[int];
  int pair_count[int];

  function automatic void add_point(ref fit_t fit, input int x, input longint y);
    if (fit.points == 0) begin
      fit.low  = x;
      fit.high = x;
    end
    fit.points++;
    if (x < fit.low) fit.low = x;
    if (x > fit.high) fit.high = x;
    fit.sum_x += real'(x);
    fit.sum_y += real'(y);
    fit.sum_xx += real'(x) * real'(x);
    fit.sum_xy += real'(x) * real'(y);
  endfunction

  function automatic real slope(fit_t fit);
    real count = real'(fit.points);
    return (count * fit.sum_xy - fit.sum_x * fit.sum_y) / (count * fit.sum_xx - fit.sum_x * fit.sum_x);
  endfunction

  // One line per profile slot: "PROFILE slot t_iter t_head t_tail t_in t_conv k_cols"
  function automatic void load();
    line_t lines[$];
    if (load_lines("timing.txt", lines) < 0) $fatal(1, "cannot open %s/timing.txt", vector_dir);
    foreach (lines[i]) begin
      int slot;
      if (lines[i][0] != "PROFILE" || lines[i].size() != 8)
        $fatal(1, "timing.txt line %0d: expected a PROFILE line", i + 1);
      slot = int'(to_num(lines[i][1]));
      if (slot >= NumProfiles) $fatal(1, "timing.txt line %0d: profile %0d", i + 1, slot);
      t_iter[slot] = longint'(to_num(lines[i][2]));
      if (t_head >= 0 && t_head != longint'(to_num(
              lines[i][3]
          )) || t_in >= 0 && t_in != longint'(to_num(
              lines[i][5]
          )) || t_conv >= 0 && t_conv != longint'(to_num(
              lines[i][6]
          )))
        $fatal(1, "timing.txt: T_head, T_in and T_conv must be the same for every profile");
      t_head = longint'(to_num(lines[i][3]));
      t_tail[slot] = longint'(to_num(lines[i][4]));
      t_in = longint'(to_num(lines[i][5]));
      t_conv = longint'(to_num(lines[i][6]));
    end
    if (t_conv < 0) $fatal(1, "timing.txt: no PROFILE line");
  endfunction

  // Bound on the cycles between two events of any progress, for the watchdog
  function automatic longint progress_bound(int max_gap);
    longint longest_iter = 0;
    longint longest_tail = 0;
    longint most_iterations = 1;
    foreach (t_iter[p]) if (t_iter[p] > longest_iter) longest_iter = t_iter[p];
    foreach (t_tail[p]) if (t_tail[p] > longest_tail) longest_tail = t_tail[p];
    foreach (iter_max[s])
    if (longint'(iter_max[s]) > most_iterations) most_iterations = longint'(iter_max[s]);
    return 2 * (t_in + t_conv + t_head + longest_tail + (most_iterations + 1) * longest_iter) +
        longint'(max_gap) + 2000;
  endfunction

  function automatic int limit(int step);
    return iter_max[step] == 0 ? 1 : iter_max[step];
  endfunction

  function automatic void run();
    longint page_free[2] = '{Never, Never};
    longint previous_end = Never;
    longint buffer_busy = Never;
    int job_of_tag[NumTags];
    int jobs_started[NumTags];
    bit previous_emits = 1'b0;
    longint previous_first = 0;

    foreach (job_of_tag[t]) job_of_tag[t] = -1;

    if (out_ready_random) begin
      skipped = "output back-pressure";
      return;
    end
    foreach (vy_scoreboard::expected[i]) begin
      if (vy_scoreboard::expected[i].outcome == int'(OutAborted)) begin
        skipped = "aborted jobs";
        return;
      end
    end

    foreach (reads_done[n]) begin
      int tag = reads_done[n].tag;
      int step = reads_done[n].step;
      int index;
      int iterations;
      int profile;
      bit decodes;
      bit emits;
      int page;
      longint taken;
      longint ready;
      longint start;
      longint finish;

      // Job of the read
      if (step == 0) begin
        if (jobs_started[tag] >= vy_scoreboard::by_tag_count(tag)) begin
          fail($sformatf("latency: step-0 read of tag %0d has no packet in expect.txt", tag));
          return;
        end
        job_of_tag[tag] = vy_scoreboard::by_tag_index(tag, jobs_started[tag]++);
      end
      index = job_of_tag[tag];
      if (index < 0) begin
        fail($sformatf("latency: step-%0d read of tag %0d belongs to no job", step, tag));
        return;
      end

      case (vy_scoreboard::expected[index].outcome)
        int'(OutSuccess), int'(OutFail): begin
          decodes = step <= vy_scoreboard::expected[index].step;
          emits   = step == vy_scoreboard::expected[index].step;
        end
        int'(OutBadProfile): begin
          decodes = 1'b0;
          emits   = 1'b0;
        end
        default: begin
          decodes = step < vy_scoreboard::expected[index].step;
          emits   = 1'b0;
        end
      endcase
      if (!decodes) continue;

      profile = vy_scoreboard::expected[index].profile;
      iterations = emits ? vy_scoreboard::expected[index].iterations : limit(step);
      if (t_iter[profile] < 0 || t_tail[profile] < 0) begin
        fail($sformatf("timing.txt has no t_iter or t_tail for profile %0d", profile));
        return;
      end

      // Channel page freed first, then the core. The block takes the last beat from its
      // input register t_in cycles after the port accepted it.
      page   = page_free[0] <= page_free[1] ? 0 : 1;
      taken  = reads_done[n].last_beat + t_in;
      ready  = (taken > page_free[page] ? taken : page_free[page]) + t_conv;
      start  = ready > previous_end + 1 ? ready : previous_end + 1;
      finish = start + t_head + longint'(iterations) * t_iter[profile] + t_tail[profile] - 2;
      if (emits && finish <= buffer_busy) finish = buffer_busy + 1;
      page_free[page] = finish;

      if (emits) begin
        longint want = finish + 2;
        longint seen = vy_scoreboard::expected[index].first_beat;
        checked++;
        if (seen != want) begin
          string first;
          string detail;
          deviations++;
          first = vy_scoreboard::describe(index);
          first = $sformatf(
              "%s: first output beat at cycle %0d, expected %0d (deviation %0d)",
              first,
              seen,
              want,
              seen - want
          );
          detail = $sformatf(
              "\n    last input beat %0d, ready %0d, start %0d, %0d iterations",
              reads_done[n].last_beat,
              ready,
              start,
              iterations
          );
          fail({first, detail});
        end
        buffer_busy = seen + longint'(vy_scoreboard::expected[index].nbeats);

        // Figures from decodes that met no wait, and from back-to-back decodes
        if (start == taken + t_conv)
          add_point(idle_fit[profile], iterations, seen - reads_done[n].last_beat);
        if (previous_emits && start == previous_end + 1) begin
          add_point(pair_fit[profile], iterations, seen - previous_first);
          pair_bits[iterations] += longint'(vy_scoreboard::expected[index].nbeats) * AxisW;
          pair_cycles[iterations] += seen - previous_first;
          pair_count[iterations]++;
        end
        previous_first = seen;
      end
      previous_emits = emits;
      previous_end   = finish;
    end

  endfunction

  // Decode timeline of a directed script, from timeline.txt. "DEC read profile iterations
  // packet" is one decode in decode order, with the label of its read and the index of
  // its packet in expect.txt, or -1 when it ends without a decode packet. "DROP read
  // label offset" is a read whose job is aborted before its decode, with the channel page
  // it took free again offset cycles after the named event. "RESET" frees both channel
  // pages and the core. A DEC line may end in "label offset" for a read whose last beat
  // waits in the input register: the block must take it offset cycles after the named
  // event, and the timeline runs from there.
  function automatic void run_timeline();
    line_t lines[$];
    longint page_free[2] = '{Never, Never};
    longint previous_end = Never;
    longint buffer_busy = Never;
    if (load_lines("timeline.txt", lines) < 0) begin
      skipped = "no timeline.txt";
      return;
    end
    if (lines.size() == 0) skipped = "no decode listed";
    foreach (lines[i]) begin
      string read;
      int profile;
      int iterations;
      int index;
      int page;
      longint last_beat;
      longint taken;
      longint ready;
      longint start;
      longint finish;
      if (lines[i][0] == "RESET") begin
        page_free = '{Never, Never};
        previous_end = Never;
        buffer_busy = Never;
        continue;
      end
      if (lines[i][0] == "DROP" && lines[i].size() == 4) begin
        if (!events.exists(lines[i][1]) || !events.exists(lines[i][2])) begin
          fail($sformatf("latency: DROP on line %0d names an event that never happened", i + 1));
          return;
        end
        page = page_free[0] <= page_free[1] ? 0 : 1;
        page_free[page] = events[lines[i][2]] + longint'(to_num(lines[i][3]));
        continue;
      end
      if (lines[i][0] != "DEC" || lines[i].size() < 5)
        $fatal(1, "timeline.txt line %0d: expected a DEC, DROP or RESET line", i + 1);
      read = lines[i][1];
      profile = int'(to_num(lines[i][2]));
      iterations = int'(to_num(lines[i][3]));
      index = lines[i][4] == "-1" ? -1 : int'(to_num(lines[i][4]));
      if (!events.exists(read)) begin
        fail($sformatf("latency: read '%s' of timeline.txt was never sent", read));
        return;
      end
      last_beat = events[read];
      taken = last_beat + t_in;

      // Last beat held in the input register
      if (lines[i].size() >= 7) begin
        longint seen_taken = vy_flow_pkg::taken_cycle(last_beat);
        if (!events.exists(lines[i][5])) begin
          fail($sformatf("latency: DEC on line %0d names an event that never happened", i + 1));
          return;
        end
        taken = events[lines[i][5]] + longint'(to_num(lines[i][6]));
        if (seen_taken != taken)
          fail($sformatf(
               "latency: last beat of read %s accepted at cycle %0d and taken at %0d, expected %0d",
               read,
               last_beat,
               seen_taken,
               taken
               ));
      end

      page   = page_free[0] <= page_free[1] ? 0 : 1;
      ready  = (taken > page_free[page] ? taken : page_free[page]) + t_conv;
      start  = ready > previous_end + 1 ? ready : previous_end + 1;
      finish = start + t_head + longint'(iterations) * t_iter[profile] + t_tail[profile] - 2;
      if (index >= 0 && finish <= buffer_busy) finish = buffer_busy + 1;
      page_free[page] = finish;
      previous_end = finish;

      if (index >= 0) begin
        longint want = finish + 2;
        longint seen = vy_scoreboard::expected[index].first_beat;
        checked++;
        if (!vy_scoreboard::expected[index].received || seen != want) begin
          deviations++;
          fail($sformatf(
               "%s: first output beat at cycle %0d, expected %0d (deviation %0d)\n    read %s last beat %0d, ready %0d, start %0d, %0d iterations",
               vy_scoreboard::describe(
                   index
               ),
               seen,
               want,
               seen - want,
               read,
               last_beat,
               ready,
               start,
               iterations
               ));
        end
        buffer_busy = seen + longint'(vy_scoreboard::expected[index].nbeats);
      end
    end
  endfunction

  function automatic string figures();
    string text = "";
    foreach (idle_fit[p]) begin
      if (idle_fit[p].high > idle_fit[p].low)
        text = {text, $sformatf(" t_iter[%0d]=%0.1f", p, slope(idle_fit[p]))};
      else if (pair_fit[p].high > pair_fit[p].low)
        text = {text, $sformatf(" t_iter[%0d]=%0.1f(back-to-back)", p, slope(pair_fit[p]))};
    end
    if (text == "") text = " t_iter=n/a";
    if (pair_count.size() == 0) text = {text, " throughput=n/a"};
    foreach (pair_count[iterations])
    text = {
      text,
      $sformatf(
          " throughput(I=%0d)=%0.3fGb/s(%0d pairs)",
          iterations,
          real'(pair_bits[iterations]) / real'(pair_cycles[iterations]) * ClockGhz,
          pair_count[iterations]
      )
    };
    return text;
  endfunction

endpackage
