// Shared state, random numbers and file parsing of the top-level testbench.
package vy_tb_pkg;

  // Simulation state
  longint cycle = 0;
  longint last_progress = 0;
  int errors = 0;
  int detail_budget = 20;
  string case_name = "";
  string vector_dir = "";

  // Register shadow, updated by the setup sequence
  logic [3:0] epoch = 0;
  int iter_max[3] = '{10, 10, 10};
  logic [7:0] ofs_step1[3] = '{default: 0};
  logic [7:0] ofs_step2[7] = '{default: 0};

  // Case options
  bit in_gap_random = 0;
  bit out_ready_random = 0;

  // Directed scripts: output ready held low on request, for every beat or for status
  // beats only, and named event cycles
  bit script_mode = 0;
  bit out_hold = 0;
  bit out_hold_last = 0;
  longint events[string];

  // Read completions, in input stream order
  typedef struct {
    int tag;
    int step;
    longint last_beat;
  } read_done_t;

  read_done_t reads_done[$];

  // Packets completed per tag, so that a tag is reused only once it is free
  int packets_by_tag[32] = '{default: 0};

  // Packet as seen on the output
  typedef struct {
    int tag;
    int nbeats;
    longint first_beat;
    longint last_beat;
    logic [127:0] status;
  } packet_seen_t;

  function automatic void progress();
    last_progress = cycle;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= detail_budget) $display("[%0d] ERROR %s", cycle, msg);
    else if (errors == detail_budget + 1) $display("[%0d] ERROR further errors not shown", cycle);
  endfunction

  // xorshift32, one state per process so that runs are reproducible
  function automatic int unsigned rnd(ref int unsigned state);
    if (state == 0) state = 32'h2545_f491;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned rnd_range(ref int unsigned state, input int unsigned low,
                                            input int unsigned high);
    return low + rnd(state) % (high - low + 1);
  endfunction

  function automatic int unsigned seed_for(int unsigned seed, int unsigned stream);
    int unsigned state = seed * 32'h9e37_79b9 + stream * 32'h85eb_ca6b + 32'h1234_5679;
    if (state == 0) state = 32'h1;
    return state;
  endfunction

  // Line tokenizer: whitespace separated, '#' starts a comment
  function automatic void split(string line, ref string tokens[$]);
    string token = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      if (c == "#") break;
      if (c == " " || c == "\t" || c == "\n" || c == "\r" || c == ",") begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(c)};
      end
    end
    if (token.len() > 0) tokens.push_back(token);
  endfunction

  // Numbers are decimal unless they carry a 0x prefix
  function automatic logic [127:0] to_num(string token);
    logic [127:0] value = '0;
    if (token.len() > 2 && token[0] == "0" && (token[1] == "x" || token[1] == "X")) begin
      for (int i = 2; i < token.len(); i++) value = (value << 4) | 128'(hex_digit(token[i]));
    end else begin
      for (int i = 0; i < token.len(); i++) begin
        if (token[i] < "0" || token[i] > "9") $fatal(1, "bad number '%s'", token);
        value = value * 10 + 128'(token[i] - 8'd48);
      end
    end
    return value;
  endfunction

  function automatic logic [127:0] to_hex(string token);
    logic [127:0] value = '0;
    int start = 0;
    if (token.len() > 2 && token[0] == "0" && (token[1] == "x" || token[1] == "X")) start = 2;
    for (int i = start; i < token.len(); i++) begin
      if (token[i] != "_") value = (value << 4) | 128'(hex_digit(token[i]));
    end
    return value;
  endfunction

  function automatic logic [3:0] hex_digit(byte c);
    if (c >= "0" && c <= "9") return 4'(c - 8'd48);
    if (c >= "a" && c <= "f") return 4'(c - 8'd87);
    if (c >= "A" && c <= "F") return 4'(c - 8'd55);
    $fatal(1, "bad hex digit '%c'", c);
    return 4'd0;
  endfunction

  // Reads a whole vector file as token lines, blank lines dropped
  typedef string line_t[$];

  function automatic int load_lines(string name, ref line_t lines[$]);
    int fd;
    string line;
    string tokens[$];
    lines.delete();
    fd = $fopen({vector_dir, "/", name}, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) > 0) begin
      split(line, tokens);
      if (tokens.size() > 0) lines.push_back(tokens);
    end
    $fclose(fd);
    return lines.size();
  endfunction

  function automatic bit has_file(string name);
    int fd = $fopen({vector_dir, "/", name}, "r");
    if (fd == 0) return 1'b0;
    $fclose(fd);
    return 1'b1;
  endfunction

  // Named event cycles of a script
  function automatic void mark(string label, longint at);
    events[label] = at;
  endfunction

  function automatic longint event_cycle(string label);
    if (!events.exists(label)) begin
      fail($sformatf("script: no event named '%s' yet", label));
      return -1;
    end
    return events[label];
  endfunction

endpackage
