// LLR conversion of vy_ingest. The strobe count of every bit picks a region of the
// step's LLR table, whose sign is the bit's hard decision and whose magnitude is the
// cost of flipping it. Stage B adds up the flipped bits of every candidate symbol,
// so each lane gets 16 costs two cycles after its count word.
module vy_ingest_llr
  import vy_pkg::*;
#(
  localparam int unsigned CountWordW = AxisW * StrobeW
) (
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,

  input logic             tbl_load_i,
  input logic [StepW-1:0] step_i,

  input logic [CountWordW-1:0] counts_i,
  input logic                  half_i,

  output logic [Lanes-1:0][GfSize-1:0][LlrW-1:0] cost_o
);

  `include "vy_assert.svh"

  localparam int unsigned WordBits = Lanes * SymW;
  localparam int unsigned MagW = TblW - 1;
  localparam int unsigned CostW = LlrW + 1;
  localparam int unsigned Regions = 8;
  localparam logic [StepW-1:0] MaxStep = 2'd2;
  localparam tbl_llr_t TblMin = -6'sd32;
  localparam tbl_llr_t TblMinClamp = -6'sd31;

  logic [Regions-1:0]           tbl_neg_q;
  logic [Regions-1:0][MagW-1:0] tbl_mag_q;

  // Region table of the read's step, sampled in the first conversion cycle
  always_ff @(posedge clk_i) begin
    if (tbl_load_i) begin
      for (int unsigned r = 0; r < Regions; r++) begin
        tbl_llr_t value;
        unique case (step_i)
          2'd0:    value = (r < 2) ? cfg_i.llr_step0[r%2] : '0;
          2'd1:    value = (r < 4) ? cfg_i.llr_step1[r%4] : '0;
          default: value = cfg_i.llr_step2[r];
        endcase
        if (value == TblMin) begin
          value = TblMinClamp;
        end
        tbl_neg_q[r] <= value[TblW-1];
        tbl_mag_q[r] <= value[TblW-1] ? MagW'(-value) : MagW'(value);
      end
    end
  end

  // Stage A: region of every bit to hard decision and cost
  logic [WordBits-1:0]           hd_q;
  logic [WordBits-1:0][MagW-1:0] mag_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < WordBits; i++) begin
      logic [StrobeW-1:0] region;
      region = counts_i[StrobeW*(WordBits*half_i+i)+:StrobeW];
      hd_q[i]  <= tbl_neg_q[region];
      mag_q[i] <= tbl_mag_q[region];
    end
  end

  // Stage B: cost of every candidate symbol, saturated
  logic [Lanes-1:0][GfSize-1:0][LlrW-1:0] cost_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < Lanes; b++) begin
      for (int unsigned x = 0; x < GfSize; x++) begin
        logic [CostW-1:0] sum;
        sum = '0;
        for (int unsigned i = 0; i < SymW; i++) begin
          if (x[i] != hd_q[SymW*b+i]) begin
            sum = sum + CostW'(mag_q[SymW*b+i]);
          end
        end
        cost_q[b][x] <= (sum > CostW'(LlrMax)) ? LlrW'(LlrMax) : sum[LlrW-1:0];
      end
    end
  end

  assign cost_o = cost_q;

  // Only the LLR tables of the configuration are used here
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  `VY_ASSERT(a_table_step, tbl_load_i |-> step_i <= MaxStep)

endmodule
