// Testbench of vy_ecn against model vectors, one list pair per cycle.
module tb_ecn;
  import vy_pkg::*;

  localparam int unsigned Latency = 4;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned DrainCycles = 12;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned Absent = 255;

  logic  clk_i = 1'b0;
  logic  rst_ni;
  logic  valid_i;
  list_t a_i;
  list_t b_i;
  logic  valid_o;
  list_t c_o;

  vy_ecn dut (.*);

  // Properties of the ECN and selector proofs
  bind vy_ecn vy_ecn_invariants u_invariants (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .row_i         (sym_q[0]),
    .merged_valid_i(valid_q[1]),
    .present_i     (present_q),
    .valid_i       (valid_o),
    .list_i        (c_o),
    .first_llr_i   (sel_llr[0])
  );

  bind vy_sel6of16 vy_sel6of16_contract #(
    .W    (W),
    .Cands(Cands)
  ) u_contract (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (en_i),
    .val_i  (val_i),
    .valid_i(valid_i),
    .sym_o  (sym_o),
    .val_o  (val_o)
  );

  bind vy_sel6of16 vy_sel6of16_ranks #(
    .W    (W),
    .Cands(Cands)
  ) u_ranks (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .en_i       (en_i),
    .val_i      (val_i),
    .valid_i    (valid_i),
    .beats_i    (beats_q),
    .stage_val_i(val_q),
    .rank_i     (rank)
  );

  always #5 clk_i = ~clk_i;

  typedef struct {
    logic  valid;
    list_t a;
    list_t b;
    list_t c;
  } stim_t;

  stim_t       stim[];
  string       test_name;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned watchdog_cycles = 0;
  int unsigned cycle = 0;

  // Helpers

  function automatic int unsigned llr_of(list_t l, int k);
    return (k == 0) ? 0 : int'(l.llr[k]);
  endfunction

  function automatic string list_str(list_t l);
    string s = "[";
    for (int k = 0; k < Nm; k++) begin
      if (k > 0) s = {s, " "};
      s = {s, $sformatf("%0h:%0d", l.sym[k], llr_of(l, k))};
    end
    return {s, "]"};
  endfunction

  // Smallest saturated sum carrying symbol x, or Absent
  function automatic int unsigned merged(list_t a, list_t b, gf_t x);
    int unsigned best = Absent;
    for (int i = 0; i < Nm; i++) begin
      for (int j = 0; j < Nm; j++) begin
        if ((a.sym[i] ^ b.sym[j]) == x) begin
          int unsigned sum = llr_of(a, i) + llr_of(b, j);
          if (sum > LlrMax) sum = LlrMax;
          if (sum < best) best = sum;
        end
      end
    end
    return best;
  endfunction

  function automatic string check_invariants(list_t a, list_t b, list_t c);
    logic [GfSize-1:0] listed = '0;
    for (int k = 0; k < Nm; k++) begin
      if (listed[c.sym[k]]) return $sformatf("symbol %0h listed twice", c.sym[k]);
      listed[c.sym[k]] = 1'b1;
    end

    for (int k = 0; k + 1 < Nm; k++) begin
      if (llr_of(c, k) > llr_of(c, k + 1)) return $sformatf("LLR decreases after entry %0d", k);
      if (llr_of(c, k) == llr_of(c, k + 1) && c.sym[k] > c.sym[k+1])
        return $sformatf("tie between entries %0d and %0d not in symbol order", k, k + 1);
    end

    // Every entry is the best sum of its symbol, entry 0 included, and nothing left out beats entry 5
    for (int k = 0; k < Nm; k++) begin
      if (merged(a, b, c.sym[k]) != llr_of(c, k))
        return $sformatf("entry %0d (%0h:%0d) is not the best sum %0d of its symbol", k, c.sym[k],
                         llr_of(c, k), merged(a, b, c.sym[k]));
    end
    for (int x = 0; x < GfSize; x++) begin
      if (!listed[x] && merged(a, b, gf_t'(x)) < llr_of(c, Nm - 1))
        return $sformatf("symbol %0h with sum %0d left out", x, merged(a, b, gf_t'(x)));
    end
    return "";
  endfunction

  task automatic report(string what);
    errors++;
    if (errors <= MaxReports) $display("ERROR %s cycle %0d: %s", test_name, cycle, what);
  endtask

  // Stimulus

  task automatic load_vectors(string path);
    int fd;
    int count;
    int valid;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    if ($fscanf(fd, "%d", count) != 1 || count <= 0) $fatal(1, "bad header in %s", path);
    stim = new[count];
    foreach (stim[n]) begin
      if ($fscanf(fd, "%d %h %h %h", valid, stim[n].a, stim[n].b, stim[n].c) != 4)
        $fatal(1, "%s: vector %0d unreadable", path, n);
      stim[n].valid = valid[0];
    end
    $fclose(fd);
  endtask

  task automatic drive_idle();
    valid_i <= 1'b0;
    a_i <= list_t'({$urandom, $urandom});
    b_i <= list_t'({$urandom, $urandom});
  endtask

  // Checks

  task automatic check_cycle(int unsigned n);
    stim_t sent;
    logic  expect_valid;
    string problem;
    expect_valid = (n >= Latency) && (n - Latency < stim.size()) && stim[n-Latency].valid;
    if (valid_o !== expect_valid) begin
      report($sformatf("valid_o %b, expected %b", valid_o, expect_valid));
      return;
    end
    if (!expect_valid) return;

    sent = stim[n-Latency];
    checked++;
    if (c_o !== sent.c)
      report($sformatf("A %s B %s: expected %s, seen %s", list_str(sent.a), list_str(sent.b),
                       list_str(sent.c), list_str(c_o)));
    problem = check_invariants(sent.a, sent.b, c_o);
    if (problem != "")
      report($sformatf("A %s B %s seen %s: %s", list_str(sent.a), list_str(sent.b), list_str(c_o),
                       problem));
  endtask

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=<file>");
    if (!$value$plusargs("test=%s", test_name)) test_name = path;
    load_vectors(path);
    watchdog_cycles = stim.size() + ResetCycles + DrainCycles + 100;

    // Reset, asserted with an edge before the first clock so that random flop states clear
    rst_ni = 1'b1;
    drive_idle();
    #1 rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    rst_ni <= 1'b1;

    // Cycle n drives stim[n] and checks the output due in that cycle
    for (cycle = 0; cycle < stim.size() + Latency + DrainCycles; cycle++) begin
      @(posedge clk_i);
      if (cycle < stim.size()) begin
        valid_i <= stim[cycle].valid;
        a_i <= stim[cycle].a;
        b_i <= stim[cycle].b;
        if (!stim[cycle].valid) drive_idle();
      end else begin
        drive_idle();
      end
      @(negedge clk_i);
      check_cycle(cycle);
    end

    if (checked == 0) report("no output checked");
    if (errors == 0) $display("RESULT %s PASS %0d lists checked", test_name, checked);
    else $display("RESULT %s FAIL %0d errors in %0d lists", test_name, errors, checked);
    $finish;
  end

  // Watchdog
  initial begin
    wait (watchdog_cycles != 0);
    repeat (watchdog_cycles) @(posedge clk_i);
    $fatal(1, "RESULT %s FAIL watchdog after %0d cycles", test_name, watchdog_cycles);
  end

endmodule
