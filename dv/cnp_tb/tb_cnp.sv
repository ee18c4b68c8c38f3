// Testbench of vy_cnp: replays V2C, retire and squash events of model layer sequences and
// checks every C2V word in the cycle of its retire event.
module tb_cnp;
  import vy_pkg::*;
  import vy_gf_pkg::*;

  localparam int unsigned ResetCycles = 6;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned LayerSlots = 4;

  logic              clk_i = 1'b0;
  logic              rst_ni;
  logic              squash_i;
  logic              v2c_valid_i;
  edge_t             v2c_edge_i;
  list_t [Lanes-1:0] v2c_i;
  logic              ret_valid_i;
  edge_t             ret_i;
  logic              c2v_valid_o;
  list_t [Lanes-1:0] c2v_o;

  vy_cnp dut (.*);

  // Properties of the ECN and selector proofs in every ECN. The rank steps of the
  // selector proof run in tb_ecn only, because they cost 4,096 terms per selector.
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

  always #5 clk_i = ~clk_i;

  typedef struct {
    int unsigned       cycle;
    logic              squash;
    logic              v2c_valid;
    edge_t             v2c_edge;
    list_t [Lanes-1:0] v2c;
    logic              ret_valid;
    edge_t             ret;
    list_t [Lanes-1:0] c2v;
  } event_t;

  event_t      events[];
  int unsigned end_cycle;
  string       test_name;
  int unsigned errors = 0;
  int unsigned checked_words = 0;
  int unsigned checked_decisions = 0;
  int unsigned watchdog_cycles = 0;
  int unsigned cycle = 0;

  // V2C lists of the last few layers, in the check domain, for the invariant checks
  list_t       seen_v2c [LayerSlots][MaxDeg][Groups][Lanes];
  int unsigned layers_in = 0;
  int unsigned layers_out = 0;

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

  function automatic list_t to_check_domain(list_t l, gf_t h);
    for (int k = 0; k < Nm; k++) l.sym[k] = gf_mul(l.sym[k], h);
    return l;
  endfunction

  function automatic logic same_pairs(list_t a, list_t b);
    for (int i = 0; i < Nm; i++) begin
      logic found = 1'b0;
      for (int j = 0; j < Nm; j++)
        if (a.sym[i] == b.sym[j] && llr_of(a, i) == llr_of(b, j)) found = 1'b1;
      if (!found) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string edge_str(edge_t e);
    return $sformatf("edge %0d of degree %0d, group %0d, coef %0h, lpar %0d, layer %0d", e.edge_idx,
                     e.deg, e.grp, e.coef, e.lpar, e.layer);
  endfunction

  task automatic report(string what);
    errors++;
    if (errors <= MaxReports) $display("ERROR %s cycle %0d: %s", test_name, cycle, what);
  endtask

  // Stimulus

  task automatic load_vectors(string path);
    int fd;
    int count;
    int squash;
    int v2c_valid;
    int ret_valid;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    if ($fscanf(fd, "%d %d", count, end_cycle) != 2 || count <= 0)
      $fatal(1, "bad header in %s", path);
    events = new[count];
    foreach (events[n]) begin
      if ($fscanf(fd, "%d %d %d %h %h %d %h %h", events[n].cycle, squash, v2c_valid,
                  events[n].v2c_edge, events[n].v2c, ret_valid, events[n].ret, events[n].c2v) != 8)
        $fatal(1, "%s: event %0d unreadable", path, n);
      events[n].squash = squash[0];
      events[n].v2c_valid = v2c_valid[0];
      events[n].ret_valid = ret_valid[0];
      if (n > 0 && events[n].cycle <= events[n-1].cycle) $fatal(1, "%s: events out of order", path);
    end
    $fclose(fd);
    if (events[count-1].cycle >= end_cycle) $fatal(1, "%s: end cycle before the last event", path);
  endtask

  function automatic list_t [Lanes-1:0] random_lists();
    list_t [Lanes-1:0] lists;
    for (int k = 0; k < Lanes; k++) lists[k] = list_t'({$urandom, $urandom});
    return lists;
  endfunction

  // Payload inputs carry noise whenever their valid is low
  task automatic drive(event_t ev);
    squash_i <= ev.squash;
    v2c_valid_i <= ev.v2c_valid;
    v2c_edge_i <= ev.v2c_valid ? ev.v2c_edge : edge_t'({$urandom, $urandom});
    v2c_i <= ev.v2c_valid ? ev.v2c : random_lists();
    ret_valid_i <= ev.ret_valid;
    ret_i <= ev.ret_valid ? ev.ret : edge_t'({$urandom, $urandom});
  endtask

  task automatic drive_idle();
    event_t idle;
    idle.squash = 1'b0;
    idle.v2c_valid = 1'b0;
    idle.ret_valid = 1'b0;
    drive(idle);
  endtask

  task automatic record_inputs(event_t ev);
    if (ev.squash) layers_out = layers_in;
    if (ev.v2c_valid) begin
      int unsigned slot;
      if (ev.v2c_edge.edge_idx == 0 && ev.v2c_edge.grp == 0) layers_in++;
      slot = layers_in % LayerSlots;
      for (int k = 0; k < Lanes; k++)
        seen_v2c[slot][ev.v2c_edge.edge_idx][ev.v2c_edge.grp][k] =
            to_check_domain(ev.v2c[k], ev.v2c_edge.coef);
    end
    if (ev.ret_valid && ev.ret.edge_idx == ev.ret.deg - 1 && ev.ret.grp == 0) layers_out++;
  endtask

  // Checks

  // Structural checks of one C2V list, independent of the model
  task automatic check_invariants(edge_t ret, int lane, list_t seen);
    logic [GfSize-1:0] listed = '0;
    list_t             check;
    int unsigned       slot;
    logic              unique_zero = 1'b1;
    gf_t               hard = '0;
    string             where;
    where = $sformatf("%s, lane %0d, seen %s", edge_str(ret), lane, list_str(seen));

    for (int k = 0; k < Nm; k++) begin
      if (listed[seen.sym[k]]) report($sformatf("%s: symbol %0h listed twice", where, seen.sym[k]));
      listed[seen.sym[k]] = 1'b1;
    end
    for (int k = 0; k + 1 < Nm; k++)
      if (llr_of(seen, k) > llr_of(seen, k + 1))
        report($sformatf("%s: LLR decreases after entry %0d", where, k));

    // Every C2V list of a row of degree 3 or more comes from an ECN, so ties are in symbol
    // order in the check domain
    check = to_check_domain(seen, ret.coef);
    if (ret.deg >= 3) begin
      for (int k = 0; k + 1 < Nm; k++)
        if (llr_of(check, k) == llr_of(check, k + 1) && check.sym[k] > check.sym[k+1])
          report($sformatf("%s: tie between entries %0d and %0d not in check-domain symbol order",
                           where, k, k + 1));
    end

    // Entry 0 is the sum of the other edges' entries 0 when each of them is the only zero
    slot = layers_out % LayerSlots;
    for (int e = 0; e < int'(ret.deg); e++) begin
      if (e == int'(ret.edge_idx)) continue;
      if (seen_v2c[slot][e][ret.grp][lane].llr[1] == 0) unique_zero = 1'b0;
      hard ^= seen_v2c[slot][e][ret.grp][lane].sym[0];
    end
    if (unique_zero) begin
      checked_decisions++;
      if (check.sym[0] != hard)
        report($sformatf("%s: entry 0 is %0h in the check domain, the other edges give %0h", where,
                         check.sym[0], hard));
    end
  endtask

  task automatic check_outputs(event_t ev);
    string note;
    if (c2v_valid_o !== ev.ret_valid) begin
      note = ev.ret_valid ? {" for ", edge_str(ev.ret)} : " (no retire event)";
      report($sformatf("c2v_valid_o %b, expected %b%s", c2v_valid_o, ev.ret_valid, note));
      return;
    end
    if (!ev.ret_valid) return;

    for (int k = 0; k < Lanes; k++) begin
      checked_words++;
      if (c2v_o[k] !== ev.c2v[k]) begin
        note = same_pairs(ev.c2v[k], c2v_o[k]) ? " (same pairs, other order)" : "";
        report($sformatf("%s, lane %0d: expected %s, seen %s%s", edge_str(ev.ret), k,
                         list_str(ev.c2v[k]), list_str(c2v_o[k]), note));
      end
      check_invariants(ev.ret, k, c2v_o[k]);
    end
  endtask

  initial begin
    string       path;
    int unsigned next;
    event_t      ev;
    next = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=<file>");
    if (!$value$plusargs("test=%s", test_name)) test_name = path;
    load_vectors(path);
    watchdog_cycles = end_cycle + ResetCycles + 100;

    // Reset, asserted with an edge before the first clock so that random flop states clear
    rst_ni = 1'b1;
    drive_idle();
    #1 rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    rst_ni <= 1'b1;

    // Cycle n applies the event stamped n, if any, and checks the C2V output due in it
    for (cycle = 0; cycle <= end_cycle; cycle++) begin
      @(posedge clk_i);
      ev.cycle = cycle;
      ev.squash = 1'b0;
      ev.v2c_valid = 1'b0;
      ev.ret_valid = 1'b0;
      if (next < events.size() && events[next].cycle == cycle) begin
        ev = events[next];
        next++;
      end
      drive(ev);
      record_inputs(ev);
      @(negedge clk_i);
      check_outputs(ev);
    end

    if (next != events.size()) report($sformatf("only %0d of %0d events applied", next, events.size()));
    if (checked_words == 0) report("no C2V word checked");
    if (checked_decisions == 0) report("no entry-0 check applied");
    if (errors == 0)
      $display("RESULT %s PASS %0d C2V words checked, %0d entry-0 checks", test_name, checked_words,
               checked_decisions);
    else $display("RESULT %s FAIL %0d errors in %0d C2V words", test_name, errors, checked_words);
    $finish;
  end

  // Watchdog
  initial begin
    wait (watchdog_cycles != 0);
    repeat (watchdog_cycles) @(posedge clk_i);
    $fatal(1, "RESULT %s FAIL watchdog after %0d cycles", test_name, watchdog_cycles);
  end

endmodule
