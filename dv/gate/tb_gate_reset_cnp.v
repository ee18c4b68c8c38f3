// Reset from X of the synthesized vy_cnp_lane netlist, in plain Verilog for Icarus.
`timescale 1ns / 1ps

module tb_gate_reset_cnp;

  localparam HalfPeriod = 1.1765;
  localparam ResetCycles = 16;
  localparam IdleCycles = 32;
  localparam EcnStages = 4;
  localparam OutStages = 9;
  localparam DrainCycles = 12;
  localparam [7:0] Addr = 8'd77;
  localparam [3:0] Coef = 4'd1;
  localparam [53:0] List = {6'd5, 6'd4, 6'd3, 6'd2, 6'd1, 24'h543210};

  reg            clk;
  reg            rst_n;
  reg            in_valid;
  reg     [ 3:0] in_coef;
  reg     [53:0] v2c;
  reg            fwd_valid;
  reg            fwd_from_v2c;
  reg            v2c_we_next;
  reg     [ 7:0] v2c_waddr_next;
  reg            fwd_we_next;
  reg     [ 7:0] fwd_waddr_next;
  reg            buf_re_next;
  reg     [ 7:0] v2c_raddr_next;
  reg     [ 7:0] fwd_raddr_next;
  reg            bwd_first;
  reg            bwd_valid;
  reg            out_valid;
  reg            out_from_fwd;
  reg            out_from_last;
  reg     [ 3:0] out_coef;
  wire    [53:0] c2v;

  integer        cycle;
  integer        errors;
  integer        checked;
  reg            idle;
  reg            c2v_written;

  vy_cnp_lane u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .in_valid_i      (in_valid),
      .in_coef_i       (in_coef),
      .v2c_i           (v2c),
      .fwd_valid_i     (fwd_valid),
      .fwd_from_v2c_i  (fwd_from_v2c),
      .v2c_we_next_i   (v2c_we_next),
      .v2c_waddr_next_i(v2c_waddr_next),
      .fwd_we_next_i   (fwd_we_next),
      .fwd_waddr_next_i(fwd_waddr_next),
      .buf_re_next_i   (buf_re_next),
      .v2c_raddr_next_i(v2c_raddr_next),
      .fwd_raddr_next_i(fwd_raddr_next),
      .bwd_first_i     (bwd_first),
      .bwd_valid_i     (bwd_valid),
      .out_valid_i     (out_valid),
      .out_from_fwd_i  (out_from_fwd),
      .out_from_last_i (out_from_last),
      .out_coef_i      (out_coef),
      .c2v_o           (c2v)
  );

  // The lane has no control output. The sequencer of vy_cnp drives every valid and
  // select, and c2v_o is data that may stay X until the first exit writes it. What
  // must be known after reset is the control the lane keeps itself: the buffer
  // enables and addresses (reset in the RTL), the enables at every buffer macro and
  // the ECN valids. The enables are also taken at the macro pins, because the macro
  // model skips a write on an X enable and the X would not show further on.
  wire [1:0] v2c_buf_enables = {u_dut.u_pipe.u_v2c_buf.we_i, u_dut.u_pipe.u_v2c_buf.re_i};
  wire [1:0] fwd_buf_enables = {u_dut.u_pipe.u_fwd_buf.we_i, u_dut.u_pipe.u_fwd_buf.re_i};
  wire [31:0] buf_addresses = {
    u_dut.u_pipe.u_v2c_buf.waddr_i,
    u_dut.u_pipe.u_v2c_buf.raddr_i,
    u_dut.u_pipe.u_fwd_buf.waddr_i,
    u_dut.u_pipe.u_fwd_buf.raddr_i
  };
  wire [7:0] tile_enables = {
    u_dut.u_pipe.u_v2c_buf.\g_macro.g_row[0].g_col[0].u_tile .wen_in,
    u_dut.u_pipe.u_v2c_buf.\g_macro.g_row[0].g_col[0].u_tile .ren_in,
    u_dut.u_pipe.u_v2c_buf.\g_macro.g_row[1].g_col[0].u_tile .wen_in,
    u_dut.u_pipe.u_v2c_buf.\g_macro.g_row[1].g_col[0].u_tile .ren_in,
    u_dut.u_pipe.u_fwd_buf.\g_macro.g_row[0].g_col[0].u_tile .wen_in,
    u_dut.u_pipe.u_fwd_buf.\g_macro.g_row[0].g_col[0].u_tile .ren_in,
    u_dut.u_pipe.u_fwd_buf.\g_macro.g_row[1].g_col[0].u_tile .wen_in,
    u_dut.u_pipe.u_fwd_buf.\g_macro.g_row[1].g_col[0].u_tile .ren_in
  };
  wire [2:0] ecn_valids = {
    u_dut.u_fwd_ecn.valid_o, u_dut.u_bwd_ecn.valid_o, u_dut.u_merge_ecn.valid_o
  };
  wire [14:0] enables = {v2c_buf_enables, fwd_buf_enables, tile_enables, ecn_valids};

  task report;
    input [8*48-1:0] what;
    begin
      errors = errors + 1;
      if (errors <= 20) $display("ERROR cycle %0d: %0s", cycle, what);
    end
  endtask

  task known;
    input [8*48-1:0] name;
    input value;
    begin
      if (value !== 1'b0 && value !== 1'b1) report(name);
    end
  endtask

  task check_control;
    begin
      checked = checked + 1;
      known("X or Z on u_v2c_buf.we_i or re_i", ^v2c_buf_enables);
      known("X or Z on u_fwd_buf.we_i or re_i", ^fwd_buf_enables);
      known("X or Z on a buffer address", ^buf_addresses);
      known("X or Z on a buffer macro wen_in or ren_in", ^tile_enables);
      known("X or Z on u_fwd_ecn.valid_o", u_dut.u_fwd_ecn.valid_o);
      known("X or Z on u_bwd_ecn.valid_o", u_dut.u_bwd_ecn.valid_o);
      known("X or Z on u_merge_ecn.valid_o", u_dut.u_merge_ecn.valid_o);
      if (idle && enables !== 15'b0) report("enable or valid high while idle");
      if (!rst_n && buf_addresses !== 32'b0) report("buffer address not 0 in reset");
    end
  endtask

  // Checked a quarter cycle before each rising edge, as in tb_gate_reset
  always @(negedge clk) begin
    #(HalfPeriod / 4);
    if (cycle > 0) begin
      check_control;
      if (c2v_written) known("c2v_o X or Z after an exit", ^c2v);
    end
  end

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Idle inputs
  initial begin
    in_valid       = 1'b0;
    in_coef        = 4'd0;
    v2c            = 54'd0;
    fwd_valid      = 1'b0;
    fwd_from_v2c   = 1'b0;
    v2c_we_next    = 1'b0;
    v2c_waddr_next = 8'd0;
    fwd_we_next    = 1'b0;
    fwd_waddr_next = 8'd0;
    buf_re_next    = 1'b0;
    v2c_raddr_next = 8'd0;
    fwd_raddr_next = 8'd0;
    bwd_first      = 1'b0;
    bwd_valid      = 1'b0;
    out_valid      = 1'b0;
    out_from_fwd   = 1'b0;
    out_from_last  = 1'b0;
    out_coef       = 4'd0;
  end

  initial begin
    cycle       = 0;
    errors      = 0;
    checked     = 0;
    idle        = 1'b1;
    c2v_written = 1'b0;

    rst_n       = 1'b1;
    #(HalfPeriod / 4);
    rst_n = 1'b0;

    // The valid pipelines would flush to zero on the first clock edge in reset even
    // without their reset, so they are checked once before it as well
    #(HalfPeriod / 2);
    check_control;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    #(HalfPeriod / 2);
    rst_n = 1'b1;
    repeat (IdleCycles) @(posedge clk);

    // One edge in, written to the V2C buffer in the next cycle
    @(negedge clk);
    idle           = 1'b0;
    in_valid       = 1'b1;
    in_coef        = Coef;
    v2c            = List;
    v2c_we_next    = 1'b1;
    v2c_waddr_next = Addr;
    @(negedge clk);
    in_valid    = 1'b0;
    v2c_we_next = 1'b0;

    // F_0 through the forward ECN, into the forward buffer and out, once the V2C
    // delay is full
    repeat (EcnStages) @(posedge clk);
    @(negedge clk);
    fwd_valid      = 1'b1;
    fwd_from_v2c   = 1'b1;
    fwd_we_next    = 1'b1;
    fwd_waddr_next = Addr;
    out_valid      = 1'b1;
    out_from_fwd   = 1'b1;
    out_coef       = Coef;
    @(negedge clk);
    fwd_valid      = 1'b0;
    fwd_we_next    = 1'b0;
    out_valid      = 1'b0;
    out_from_fwd   = 1'b0;

    // Both buffer words back, a cycle after the forward write
    buf_re_next    = 1'b1;
    v2c_raddr_next = Addr;
    fwd_raddr_next = Addr;
    @(negedge clk);
    buf_re_next = 1'b0;
    fwd_from_v2c = 1'b0;

    // The backward and merge ECNs on B_{d-1} and the words read
    bwd_valid = 1'b1;
    bwd_first = 1'b1;
    @(negedge clk);
    bwd_valid = 1'b0;
    bwd_first = 1'b0;
    repeat (OutStages - 3) @(posedge clk);
    c2v_written = 1'b1;

    repeat (DrainCycles) @(posedge clk);
    @(negedge clk);
    idle = 1'b1;
    repeat (IdleCycles) @(posedge clk);

    @(negedge clk);
    #(HalfPeriod / 2);
    if (errors == 0) $display("PASS gate reset cnp_lane: %0d cycles checked, errors=0", checked);
    else $display("FAIL gate reset cnp_lane: %0d cycles checked, errors=%0d", checked, errors);
    $finish;
  end

endmodule
