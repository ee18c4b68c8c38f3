// Scoreboard: every output packet against the model's expect.txt, matched by tag.
package vy_scoreboard;
  import vy_pkg::*;
  import vy_tb_pkg::*;

  typedef struct {
    int tag;
    int job;
    int nbeats;
    int first_payload;
    int outcome;
    int step;
    int iterations;
    int corrected;
    int profile;
    bit received;
    bit mismatch;
    longint first_beat;
  } expected_t;

  expected_t expected[$];
  logic [AxisW-1:0] payload[$];
  int by_tag[NumTags][$];
  int jobs_by_tag[NumTags][$];
  int received = 0;
  int matched = 0;
  int mismatched = 0;
  int unexpected = 0;

  // A packet is "PKT tag outcome step iterations corrected profile beats" followed by
  // its payload beats, one hex line each
  function automatic void load();
    line_t lines[$];
    int jobs_of_tag[NumTags] = '{default: 0};
    if (load_lines("expect.txt", lines) < 0) $fatal(1, "cannot open %s/expect.txt", vector_dir);

    foreach (lines[i]) begin
      if (lines[i][0] == "PKT") begin
        expected_t entry;
        if (lines[i].size() < 8) $fatal(1, "expect.txt line %0d: short PKT line", i + 1);
        entry = '{default: 0};
        entry.tag = int'(to_num(lines[i][1]));
        entry.outcome = int'(to_num(lines[i][2]));
        entry.step = int'(to_num(lines[i][3]));
        entry.iterations = int'(to_num(lines[i][4]));
        entry.corrected = int'(to_num(lines[i][5]));
        entry.profile = int'(to_num(lines[i][6]));
        entry.nbeats = int'(to_num(lines[i][7]));
        entry.first_payload = payload.size();
        if (entry.tag < 0 || entry.tag >= NumTags)
          $fatal(1, "expect.txt line %0d: tag %0d", i + 1, entry.tag);
        entry.job = jobs_of_tag[entry.tag]++;
        expected.push_back(entry);
        by_tag[entry.tag].push_back(expected.size() - 1);
        jobs_by_tag[entry.tag].push_back(expected.size() - 1);
      end else begin
        if (expected.size() == 0) $fatal(1, "expect.txt line %0d: beat before PKT", i + 1);
        payload.push_back(AxisW'(to_hex(lines[i][0])));
      end
    end

    foreach (expected[i]) begin
      int listed = (i + 1 < expected.size() ? expected[i+1].first_payload : payload.size()) -
          expected[i].first_payload;
      if (listed != expected[i].nbeats)
        $fatal(
            1,
            "expect.txt: packet %0d announces %0d beats and lists %0d",
            i,
            expected[i].nbeats,
            listed
        );
    end
  endfunction

  function automatic logic [AxisW-1:0] status_word(int index);
    status_t status = '0;
    status.tag = TagW'(expected[index].tag);
    status.outcome = outcome_e'(expected[index].outcome);
    status.step = StepW'(expected[index].step);
    status.iterations = IterW'(expected[index].iterations);
    status.corrected = CountW'(expected[index].corrected);
    status.profile = ProfW'(expected[index].profile);
    return AxisW'(status);
  endfunction

  function automatic string describe(int index);
    return $sformatf(
        "case %s, packet %0d of expect.txt (tag %0d, job %0d of the tag)",
        case_name,
        index,
        expected[index].tag,
        expected[index].job
    );
  endfunction

  function automatic string status_text(logic [AxisW-1:0] word);
    status_t status = status_t'(word);
    status_t fields = '0;
    string   text;
    fields.tag = '1;
    fields.outcome = outcome_e'(3'h7);
    fields.step = '1;
    fields.iterations = '1;
    fields.corrected = '1;
    fields.profile = '1;
    text = $sformatf(
        "tag %0d outcome %0d step %0d iterations %0d corrected %0d profile %0d",
        status.tag,
        status.outcome,
        status.step,
        status.iterations,
        status.corrected,
        status.profile
    );
    if ((word & ~AxisW'(fields)) != 0) text = {text, ", reserved bits set"};
    return text;
  endfunction

  function automatic void check_packet(packet_seen_t packet, ref logic [AxisW-1:0] beats[$]);
    int index;
    int first_bad = -1;
    int bad_beats = 0;
    logic [AxisW-1:0] expected_status;
    received++;

    if (by_tag[packet.tag].size() == 0) begin
      unexpected++;
      fail($sformatf(
           "unexpected packet: %0d payload beats, status %s, first beat at cycle %0d",
           beats.size(),
           status_text(
               packet.status
           ),
           packet.first_beat
           ));
      return;
    end
    index = by_tag[packet.tag].pop_front();
    expected[index].received = 1'b1;
    expected[index].first_beat = packet.first_beat;

    if (beats.size() != expected[index].nbeats) begin
      expected[index].mismatch = 1'b1;
      fail($sformatf(
           "%s: %0d payload beats expected, %0d seen",
           describe(
               index
           ),
           expected[index].nbeats,
           beats.size()
           ));
    end

    foreach (beats[n]) begin
      if (n < expected[index].nbeats && beats[n] !== payload[expected[index].first_payload+n]) begin
        if (first_bad < 0) first_bad = n;
        bad_beats++;
      end
    end
    if (first_bad >= 0) begin
      logic [AxisW-1:0] want = payload[expected[index].first_payload+first_bad];
      logic [AxisW-1:0] seen = beats[first_bad];
      int symbol = -1;
      for (int k = 0; k < AxisW / SymW; k++)
      if (symbol < 0 && want[SymW*k+:SymW] !== seen[SymW*k+:SymW]) symbol = k;
      expected[index].mismatch = 1'b1;
      fail($sformatf(
           {
             "%s: payload beat %0d of %0d differs (%0d beats differ), first at symbol ",
             "%0d\n    expected 0x%032h\n    seen     0x%032h"
           },
           describe(
               index
           ),
           first_bad,
           expected[index].nbeats,
           bad_beats,
           SymsPerBeat * first_bad + symbol,
           want,
           seen
           ));
    end

    expected_status = status_word(index);
    if (packet.status !== expected_status) begin
      expected[index].mismatch = 1'b1;
      fail($sformatf(
           "%s: status beat differs\n    expected %s\n    seen     %s (0x%032h)",
           describe(
               index
           ),
           status_text(
               expected_status
           ),
           status_text(
               packet.status
           ),
           packet.status
           ));
    end

    if (expected[index].mismatch) mismatched++;
    else matched++;
  endfunction

  function automatic int by_tag_count(int tag);
    return jobs_by_tag[tag].size();
  endfunction

  function automatic int by_tag_index(int tag, int job);
    return jobs_by_tag[tag][job];
  endfunction

  function automatic bit all_received();
    foreach (expected[i]) if (!expected[i].received) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void final_check();
    foreach (expected[i])
    if (!expected[i].received) fail($sformatf("%s: never arrived", describe(i)));
  endfunction

endpackage
