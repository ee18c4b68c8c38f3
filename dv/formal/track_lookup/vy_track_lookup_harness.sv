// Proof harness of the lookup port at a small Blocks. The requester numbers its
// lookups through the id field, so every response must carry the next number in
// turn. One lookup, chosen freely when it is accepted, is timed to its response.
// Helper invariants place every owed lookup in the pipeline or the FIFO by number,
// so induction closes in one step.
module vy_track_lookup_harness
  import vy_track_pkg::*;
#(
    parameter  int unsigned Blocks  = 2,
    localparam int unsigned TableAw = (Blocks > 1) ? $clog2(Blocks) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input track_cfg_t cfg_i,
    input logic       stream_en_i,

    input logic    lk_req_valid_i,
    input lk_req_t lk_req_i,
    input logic    lk_rsp_ready_i,

    input logic                       copy_we_i,
    input logic         [TableAw-1:0] copy_waddr_i,
    input lookup_word_t               copy_wdata_i,

    input logic pick_i
);

  localparam int unsigned SeqW = IdW;
  localparam int unsigned AgeW = 3;
  localparam int unsigned RspPtrW = $clog2(RspDepth);
  localparam int unsigned CreditW = $clog2(RspDepth + 1);

  logic    req_ready;
  logic    rsp_valid;
  lk_rsp_t rsp;

  vy_track_lookup #(
      .Blocks(Blocks)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .stream_en_i   (stream_en_i),
      .lk_req_valid_i(lk_req_valid_i),
      .lk_req_ready_o(req_ready),
      .lk_req_i      (lk_req_i),
      .lk_rsp_valid_o(rsp_valid),
      .lk_rsp_ready_i(lk_rsp_ready_i),
      .lk_rsp_o      (rsp),
      .copy_we_i     (copy_we_i),
      .copy_waddr_i  (copy_waddr_i),
      .copy_wdata_i  (copy_wdata_i)
  );

  // Lookups and responses taken so far, modulo 2^IdW
  logic [SeqW-1:0] req_seq_q;
  logic [SeqW-1:0] rsp_seq_q;
  logic [SeqW-1:0] waiting;
  logic            req_take;
  logic            rsp_take;

  assign req_take = lk_req_valid_i && req_ready;
  assign rsp_take = rsp_valid && lk_rsp_ready_i;
  assign waiting  = req_seq_q - rsp_seq_q;

  // Environment: reset first, lookups numbered in order, ready and back-pressure free
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (lk_req_valid_i) begin
      assume (lk_req_i.id == req_seq_q);
    end
    if (copy_we_i) begin
      assume (32'(copy_waddr_i) < Blocks);
    end
  end

  // The followed lookup: its number and the cycles since its acceptance
  logic               picked_q;
  logic    [SeqW-1:0] pick_seq_q;
  logic    [AgeW-1:0] age_q;
  logic               rsp_held_q;
  lk_rsp_t            rsp_last_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      req_seq_q  <= '0;
      rsp_seq_q  <= '0;
      picked_q   <= 1'b0;
      rsp_held_q <= 1'b0;
    end else begin
      req_seq_q  <= req_seq_q + SeqW'(req_take);
      rsp_seq_q  <= rsp_seq_q + SeqW'(rsp_take);
      rsp_held_q <= rsp_valid && !lk_rsp_ready_i;
      rsp_last_q <= rsp;
      if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      if (picked_q && rsp_take && rsp_seq_q == pick_seq_q) begin
        picked_q <= 1'b0;
      end
      if (!picked_q && req_take && pick_i) begin
        picked_q   <= 1'b1;
        pick_seq_q <= req_seq_q;
        age_q      <= AgeW'(1);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Helper invariants: the owed lookups in order, oldest in the FIFO head
      a_dut_credits : assert (u_dut.credits_q == CreditW'(waiting));
      if (u_dut.push_valid_q) begin
        a_dut_push_id : assert (u_dut.push_rsp_q.id == rsp_seq_q + SeqW'(u_dut.fifo_count_q));
      end
      if (u_dut.calc_valid_q) begin
        a_dut_calc_id :
        assert (u_dut.calc_req_q.id == req_seq_q - SeqW'(1) - SeqW'(u_dut.read_valid_q));
      end
      if (u_dut.read_valid_q) begin
        a_dut_read_id : assert (u_dut.read_req_q.id == req_seq_q - SeqW'(1));
      end
      if (picked_q) begin
        unique case (age_q)
          AgeW'(1):
          a_dut_pick_read : assert (u_dut.read_valid_q && u_dut.read_req_q.id == pick_seq_q);
          AgeW'(2):
          a_dut_pick_calc : assert (u_dut.calc_valid_q && u_dut.calc_req_q.id == pick_seq_q);
          AgeW'(3):
          a_dut_pick_push : assert (u_dut.push_valid_q && u_dut.push_rsp_q.id == pick_seq_q);
          default:
          a_dut_pick_fifo : assert (SeqW'(pick_seq_q - rsp_seq_q) < SeqW'(u_dut.fifo_count_q));
        endcase
      end

      // Credits: ready exactly while fewer than RspDepth responses are owed
      a_waiting_range : assert (waiting <= SeqW'(RspDepth));
      a_req_ready : assert (req_ready == (stream_en_i && waiting < SeqW'(RspDepth)));

      // Every response is the oldest one owed, so none is lost, doubled or reordered
      if (rsp_valid) begin
        a_rsp_owed : assert (waiting != '0);
        a_rsp_order : assert (rsp.id == rsp_seq_q);
      end

      // A response held back keeps its value
      if (rsp_held_q) begin
        a_rsp_hold : assert (rsp_valid && rsp == rsp_last_q);
      end

      // The followed lookup's response is presented from a+4, or from the cycle after
      // the previous response was accepted
      if (picked_q) begin
        a_pick_owed : assert (SeqW'(pick_seq_q - rsp_seq_q) < waiting);
        if (rsp_seq_q == pick_seq_q) begin
          a_pick_latency : assert (rsp_valid == (age_q >= AgeW'(LatLookup)));
        end
      end
    end
  end

  // Helper invariant: the FIFO entries hold the oldest owed numbers in order
  for (genvar i = 0; i < RspDepth; i++) begin : g_fifo
    always @(posedge clk_i) begin
      if (rst_ni && (i < u_dut.fifo_count_q)) begin
        a_dut_fifo_id :
        assert (u_dut.fifo_q[u_dut.fifo_head_q+RspPtrW'(i)].id == rsp_seq_q + SeqW'(i));
      end
    end
  end

endmodule
