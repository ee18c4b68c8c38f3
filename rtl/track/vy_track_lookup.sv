// Lookup port of the tracker. A lookup accepted in cycle a reads its block from the
// lookup copy in a+1, adds the step offsets and checks its ranges in a+2, and enters
// the response FIFO at the end of a+3, so the response is presented from a+4. The
// request ready comes from a registered count of lookups whose response has not been
// accepted, so the FIFO always has an entry for every lookup in flight.
module vy_track_lookup
  import vy_track_pkg::*;
#(
    parameter  int unsigned Blocks  = 2048,
    localparam int unsigned TableAw = (Blocks > 1) ? $clog2(Blocks) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input track_cfg_t cfg_i,
    input logic       stream_en_i,

    input  logic              lk_req_valid_i,
    output logic              lk_req_ready_o,
    input  logic [LkReqW-1:0] lk_req_i,
    output logic              lk_rsp_valid_o,
    input  logic              lk_rsp_ready_i,
    output logic [LkRspW-1:0] lk_rsp_o,

    input logic                       copy_we_i,
    input logic         [TableAw-1:0] copy_waddr_i,
    input lookup_word_t               copy_wdata_i
);

  `include "vy_assert.svh"

  // verilator lint_off SYNCASYNCNET  // rst_ni also disables the assertions, that use is not a flop

  localparam int unsigned RspPtrW = $clog2(RspDepth);
  localparam int unsigned CreditW = $clog2(RspDepth + 1);
  localparam step_t BadStep = 2'd3;
  localparam ptype_t QlcOnlyType = 2'd3;

  function automatic int unsigned strobe_count(input step_t step);
    unique case (step)
      2'd0: return 1;
      2'd1: return 3;
      default: return MaxStrobes;
    endcase
  endfunction

  // Sum of two offsets, clamped to -128 and 127
  function automatic ofs_t add_saturate(input ofs_t base, input ofs_t delta);
    logic [OfsW:0] sum;
    sum = {base[OfsW-1], base} + {delta[OfsW-1], delta};
    if (sum[OfsW] != sum[OfsW-1]) begin
      return sum[OfsW] ? {1'b1, {(OfsW - 1) {1'b0}}} : {1'b0, {(OfsW - 1) {1'b1}}};
    end
    return sum[OfsW-1:0];
  endfunction

  logic                           req_take;
  logic                           rsp_take;
  logic          [   CreditW-1:0] credits_q;

  // Stage a+1, the copy read
  logic                           read_valid_q;
  lk_req_t                        read_req_q;
  logic                           read_block_ok;
  logic                           copy_re;
  lookup_word_t                   copy_rdata;

  // Stage a+2, step offsets and range checks
  logic                           calc_valid_q;
  lk_req_t                        calc_req_q;
  logic                           calc_block_ok_q;
  logic                           calc_ok;
  lookup_field_t                  calc_field;
  ofs_t          [MaxStrobes-1:0] step_row;
  lk_rsp_t                        calc_rsp;

  // Stage a+3, the FIFO push
  logic                           push_valid_q;
  lk_rsp_t                        push_rsp_q;

  // Response FIFO
  lk_rsp_t       [  RspDepth-1:0] fifo_q;
  logic          [   RspPtrW-1:0] fifo_head_q;
  logic          [   RspPtrW-1:0] fifo_tail_q;
  logic          [   CreditW-1:0] fifo_count_q;

  // Credits
  assign req_take = lk_req_valid_i && lk_req_ready_o;
  assign rsp_take = lk_rsp_valid_o && lk_rsp_ready_i;
  assign lk_req_ready_o = stream_en_i && (credits_q < CreditW'(RspDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else begin
      credits_q <= credits_q + CreditW'(req_take) - CreditW'(rsp_take);
    end
  end

  // Copy read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_req_q   <= '0;
    end else begin
      read_valid_q <= req_take;
      if (req_take) begin
        read_req_q <= lk_req_t'(lk_req_i);
      end
    end
  end

  // An out-of-range block skips the read, the RAM only takes addresses below Blocks
  assign read_block_ok = 32'(read_req_q.block) < Blocks;
  assign copy_re = read_valid_q && read_block_ok;

  vy_ram_1r1w #(
      .Words(Blocks),
      .Width(LookupWordW)
  ) u_copy (
      .clk_i  (clk_i),
      .we_i   (copy_we_i),
      .waddr_i(copy_waddr_i),
      .wdata_i(copy_wdata_i),
      .re_i   (copy_re),
      .raddr_i(TableAw'(read_req_q.block)),
      .rdata_o(copy_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_valid_q    <= 1'b0;
      calc_req_q      <= '0;
      calc_block_ok_q <= 1'b0;
    end else begin
      calc_valid_q <= read_valid_q;
      if (read_valid_q) begin
        calc_req_q      <= read_req_q;
        calc_block_ok_q <= read_block_ok;
      end
    end
  end

  // Offsets and checks, on the configuration of this cycle
  always_comb begin
    unique case (calc_req_q.step)
      2'd0: step_row = cfg_i.ofs_step[0];
      2'd1: step_row = cfg_i.ofs_step[1];
      default: step_row = cfg_i.ofs_step[2];
    endcase
  end

  assign calc_field = copy_rdata[calc_req_q.ptype];
  assign calc_ok = calc_block_ok_q && (calc_req_q.step != BadStep) &&
      (cfg_i.qlc || (calc_req_q.ptype != QlcOnlyType));

  always_comb begin
    calc_rsp    = '0;
    calc_rsp.id = calc_req_q.id;
    if (calc_ok) begin
      calc_rsp.conf    = calc_field.conf;
      calc_rsp.pending = calc_field.pending;
      for (int unsigned k = 0; k < MaxStrobes; k++) begin
        if (k < strobe_count(calc_req_q.step)) begin
          calc_rsp.offsets[k] = add_saturate(calc_field.offset, step_row[k]);
        end
      end
    end else begin
      calc_rsp.error = 1'b1;
    end
  end

  // Only the step offsets and the page-type count reach the lookups
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg_i.def_ofs,
    cfg_i.ofs_max,
    cfg_i.ofs_min,
    cfg_i.err_low,
    cfg_i.err_high,
    cfg_i.alpha,
    cfg_i.gain,
    cfg_i.enable,
    calc_req_q.block
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_q <= 1'b0;
      push_rsp_q   <= '0;
    end else begin
      push_valid_q <= calc_valid_q;
      if (calc_valid_q) begin
        push_rsp_q <= calc_rsp;
      end
    end
  end

  // Response FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q       <= '0;
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      if (push_valid_q) begin
        fifo_q[fifo_tail_q] <= push_rsp_q;
        fifo_tail_q         <= fifo_tail_q + 1'b1;
      end
      if (rsp_take) begin
        fifo_head_q <= fifo_head_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + CreditW'(push_valid_q) - CreditW'(rsp_take);
    end
  end

  assign lk_rsp_valid_o = fifo_count_q != '0;
  assign lk_rsp_o = fifo_q[fifo_head_q];

  `VY_ASSERT_INIT(a_depth_pow2, RspDepth == (1 << RspPtrW))
  `VY_ASSERT_INIT(a_depth_latency, RspDepth >= LatLookup + 2)

  // Every lookup in flight holds a credit, and the FIFO has room for each
  `VY_PROVE(
      a_credits,
      credits_q == CreditW'(read_valid_q) + CreditW'(calc_valid_q) + CreditW'(push_valid_q) + fifo_count_q)
  `VY_PROVE(a_credit_range, credits_q <= CreditW'(RspDepth))
  `VY_PROVE(a_fifo_room, !push_valid_q || (fifo_count_q < CreditW'(RspDepth)))
  `VY_PROVE(a_fifo_ptrs, RspPtrW'(fifo_tail_q - fifo_head_q) == RspPtrW'(fifo_count_q))

  // Response held until accepted
  `VY_ASSERT_HANDSHAKE(a_rsp, lk_rsp_valid_o, lk_rsp_ready_i, lk_rsp_o)

endmodule
