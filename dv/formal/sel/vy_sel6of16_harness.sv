// Proof harness of vy_sel6of16 against its contract, with the rank steps of the proof
module vy_sel6of16_harness
  import vy_pkg::*;
#(
  parameter int unsigned W = LlrW,
  parameter int unsigned Cands = GfSize
) (
  input logic clk_i,
  input logic rst_ni,
  input logic en_i,

  input logic [Cands-1:0][W-1:0] val_i,
  input logic [Cands-1:0]        valid_i
);

  gf_t  [Nm-1:0]        sym;
  logic [Nm-1:0][W-1:0] val;

  vy_sel6of16 #(
    .W    (W),
    .Cands(Cands)
  ) u_dut (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (en_i),
    .val_i  (val_i),
    .valid_i(valid_i),
    .sym_o  (sym),
    .val_o  (val)
  );

  vy_sel6of16_contract #(
    .W    (W),
    .Cands(Cands)
  ) u_contract (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (en_i),
    .val_i  (val_i),
    .valid_i(valid_i),
    .sym_o  (sym),
    .val_o  (val)
  );

  vy_sel6of16_ranks #(
    .W    (W),
    .Cands(Cands)
  ) u_ranks (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .en_i       (en_i),
    .val_i      (val_i),
    .valid_i    (valid_i),
    .beats_i    (u_dut.beats_q),
    .stage_val_i(u_dut.val_q),
    .rank_i     (u_dut.rank)
  );

  // Environment: reset first, then any enable, values and mask
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

endmodule
