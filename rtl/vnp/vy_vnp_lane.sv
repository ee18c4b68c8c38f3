// One lane of the variable-node processor. The read side forms the full V2C
// vector W = norm(P - E_old) in five stages, parks it in the hold buffer at the
// edge's slot and truncates it to the V2C list in the two selector stages. The
// retire side reads W back and forms the new posterior and the hard decision in
// five stages.
module vy_vnp_lane
  import vy_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // rst_ni also disables the assertions, that use is not a flop
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic squash_i,

  input llr_t gamma_ch_i,
  input llr_t gamma_c2v_i,

  input logic                 rd_valid_i,
  input logic                 rd_use_ch_i,
  input logic                 rd_no_c2v_i,
  input logic     [SlotW-1:0] rd_slot_i,
  input postvec_t             rd_post_i,
  input list_t                rd_ch_i,
  input list_t                rd_c2v_i,

  output list_t v2c_o,

  input logic              ret_valid_i,
  input logic  [SlotW-1:0] ret_slot_i,
  input list_t             c2v_new_i,

  output postvec_t upd_post_o,
  output gf_t      upd_dec_o
);

  `include "vy_assert.svh"

  // Sums carry one bit above the 7-bit vector range
  localparam int unsigned SumW = PostW + 1;
  localparam int unsigned QuadSize = 4;
  localparam int unsigned Quads = GfSize / QuadSize;

  // Read-side stage that holds W, and the selector stages after it
  localparam int unsigned NormStages = 5;
  localparam int unsigned SelStages = 2;
  localparam int unsigned ReadStages = NormStages + SelStages;
  localparam int unsigned HoldStage = NormStages - 1;

  typedef logic [SumW-1:0] sum_t;
  typedef sum_t [GfSize-1:0] sumvec_t;
  typedef llr_t [GfSize-1:0] llrvec_t;

  function automatic sum_t min2(sum_t a, sum_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic sum_t min4(sum_t a, sum_t b, sum_t c, sum_t d);
    return min2(min2(a, b), min2(c, d));
  endfunction

  function automatic post_t saturate(sum_t value);
    return value[SumW-1] ? post_t'(PostMax) : value[PostW-1:0];
  endfunction

  function automatic logic distinct(gf_t [Nm-1:0] sym);
    logic ok;
    ok = 1'b1;
    for (int unsigned i = 0; i < Nm; i++) begin
      for (int unsigned j = i + 1; j < Nm; j++) begin
        ok = ok && (sym[i] != sym[j]);
      end
    end
    return ok;
  endfunction

  // Read-side valid pipeline, bit k holds the slot k + 1 cycles after rd_valid_i
  logic [ReadStages-1:0] read_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else if (squash_i) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[ReadStages-2:0], rd_valid_i};
    end
  end

  // Stage 1: expand the lists and pick the prior
  llrvec_t  ch_vec;
  llrvec_t  c2v_vec;
  postvec_t prior_d;
  postvec_t prior_q;
  llrvec_t  old_d;
  llrvec_t  old_q;

  vy_expand u_expand_ch (
    .list_i (rd_ch_i),
    .gamma_i(gamma_ch_i),
    .vec_o  (ch_vec)
  );

  vy_expand u_expand_c2v (
    .list_i (rd_c2v_i),
    .gamma_i(gamma_c2v_i),
    .vec_o  (c2v_vec)
  );

  always_comb begin
    for (int unsigned x = 0; x < GfSize; x++) begin
      prior_d[x] = rd_use_ch_i ? post_t'(ch_vec[x]) : rd_post_i[x];
      old_d[x]   = rd_no_c2v_i ? '0 : c2v_vec[x];
    end
  end

  // Stage 2: P - E_old, offset by LlrMax to stay unsigned
  llrvec_t old_inv;
  sumvec_t diff_d;
  sumvec_t diff_q;

  always_comb begin
    for (int unsigned x = 0; x < GfSize; x++) begin
      old_inv[x] = ~old_q[x];
      diff_d[x]  = sum_t'(prior_q[x]) + sum_t'(old_inv[x]);
    end
  end

  // Stages 3 and 4: minimum over the vector
  sumvec_t             diff_quad_q;
  sum_t    [Quads-1:0] diff_quad_min_d;
  sum_t    [Quads-1:0] diff_quad_min_q;
  sumvec_t             diff_norm_q;
  sum_t                diff_min_d;
  sum_t                diff_min_q;

  always_comb begin
    for (int unsigned j = 0; j < Quads; j++) begin
      diff_quad_min_d[j] = min4(diff_q[QuadSize*j], diff_q[QuadSize*j+1], diff_q[QuadSize*j+2],
                                diff_q[QuadSize*j+3]);
    end
    diff_min_d =
        min4(diff_quad_min_q[0], diff_quad_min_q[1], diff_quad_min_q[2], diff_quad_min_q[3]);
  end

  // Stage 5: normalize into W
  postvec_t v2c_full_d;
  postvec_t v2c_full_q;

  always_comb begin
    for (int unsigned x = 0; x < GfSize; x++) begin
      v2c_full_d[x] = saturate(diff_norm_q[x] - diff_min_q);
    end
  end

  // Slot of the hold word travels with the data
  logic [NormStages-1:0][SlotW-1:0] slot_q;

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      prior_q   <= prior_d;
      old_q     <= old_d;
      slot_q[0] <= rd_slot_i;
    end
    if (read_valid_q[0]) begin
      diff_q    <= diff_d;
      slot_q[1] <= slot_q[0];
    end
    if (read_valid_q[1]) begin
      diff_quad_q     <= diff_q;
      diff_quad_min_q <= diff_quad_min_d;
      slot_q[2]       <= slot_q[1];
    end
    if (read_valid_q[2]) begin
      diff_norm_q <= diff_quad_q;
      diff_min_q  <= diff_min_d;
      slot_q[3]   <= slot_q[2];
    end
    if (read_valid_q[3]) begin
      v2c_full_q <= v2c_full_d;
      slot_q[4]  <= slot_q[3];
    end
  end

  // Selector stages: trunc(W)
  gf_t   [Nm-1:0] sel_sym;
  post_t [Nm-1:0] sel_val;
  logic           sel_en;

  assign sel_en = read_valid_q[HoldStage] || read_valid_q[HoldStage+1];

  vy_sel6of16 #(
    .W(PostW)
  ) u_sel (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (sel_en),
    .val_i  (v2c_full_q),
    .valid_i({GfSize{1'b1}}),
    .sym_o  (sel_sym),
    .val_o  (sel_val)
  );

  // Saturating at 63 after the selector keeps the 7-bit order of the selection
  always_comb begin
    v2c_o.sym = sel_sym;
    for (int unsigned k = 1; k < Nm; k++) begin
      v2c_o.llr[k] = sel_val[k][PostW-1] ? llr_t'(LlrMax) : sel_val[k][LlrW-1:0];
    end
  end

  // Hold buffer of W, read back at the retire event
  logic     hold_we;
  logic     hold_re;
  postvec_t hold_rdata;

  assign hold_we = read_valid_q[HoldStage] && !squash_i;
  assign hold_re = ret_valid_i && !squash_i;

  vy_ram_1r1w #(
    .Words(HoldWords),
    .Width(PostVecW)
  ) u_hold (
    .clk_i  (clk_i),
    .we_i   (hold_we),
    .waddr_i(slot_q[HoldStage]),
    .wdata_i(v2c_full_q),
    .re_i   (hold_re),
    .raddr_i(ret_slot_i),
    .rdata_o(hold_rdata)
  );

  // Retire-side valid pipeline
  localparam int unsigned UpdStages = LatUpd;

  logic [UpdStages-1:0] upd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= '0;
    end else if (squash_i) begin
      upd_valid_q <= '0;
    end else begin
      upd_valid_q <= {upd_valid_q[UpdStages-2:0], ret_valid_i};
    end
  end

  // Retire stage 1: expand C2V_new while the hold word is read
  llrvec_t new_vec;
  llrvec_t new_q;

  vy_expand u_expand_new (
    .list_i (c2v_new_i),
    .gamma_i(gamma_c2v_i),
    .vec_o  (new_vec)
  );

  // Retire stage 2: W + E_new
  sumvec_t sum_d;
  sumvec_t sum_q;

  always_comb begin
    for (int unsigned x = 0; x < GfSize; x++) begin
      sum_d[x] = sum_t'(hold_rdata[x]) + sum_t'(new_q[x]);
    end
  end

  // Retire stages 3 and 4: minimum over the vector
  sumvec_t             sum_quad_q;
  sum_t    [Quads-1:0] sum_quad_min_d;
  sum_t    [Quads-1:0] sum_quad_min_q;
  sumvec_t             sum_norm_q;
  sum_t                sum_min_d;
  sum_t                sum_min_q;

  always_comb begin
    for (int unsigned j = 0; j < Quads; j++) begin
      sum_quad_min_d[j] =
          min4(sum_q[QuadSize*j], sum_q[QuadSize*j+1], sum_q[QuadSize*j+2], sum_q[QuadSize*j+3]);
    end
    sum_min_d = min4(sum_quad_min_q[0], sum_quad_min_q[1], sum_quad_min_q[2], sum_quad_min_q[3]);
  end

  // Retire stage 5: normalize, hard decision at the first minimum
  postvec_t post_d;
  gf_t      dec_d;

  always_comb begin
    logic found;
    found = 1'b0;
    dec_d = '0;
    for (int unsigned x = 0; x < GfSize; x++) begin
      post_d[x] = saturate(sum_norm_q[x] - sum_min_q);
      if (sum_norm_q[x] == sum_min_q && !found) begin
        found = 1'b1;
        dec_d = gf_t'(x);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ret_valid_i) begin
      new_q <= new_vec;
    end
    if (upd_valid_q[0]) begin
      sum_q <= sum_d;
    end
    if (upd_valid_q[1]) begin
      sum_quad_q     <= sum_q;
      sum_quad_min_q <= sum_quad_min_d;
    end
    if (upd_valid_q[2]) begin
      sum_norm_q <= sum_quad_q;
      sum_min_q  <= sum_min_d;
    end
    if (upd_valid_q[3]) begin
      upd_post_o <= post_d;
      upd_dec_o  <= dec_d;
    end
  end

  // Checks
  `VY_ASSERT(a_squash_idle, squash_i |-> !rd_valid_i && !ret_valid_i)
  `VY_ASSERT(a_ch_distinct, rd_valid_i && rd_use_ch_i |-> distinct(rd_ch_i.sym))
  `VY_ASSERT(a_c2v_distinct, rd_valid_i && !rd_no_c2v_i |-> distinct(rd_c2v_i.sym))
  `VY_ASSERT(a_c2v_new_distinct, ret_valid_i |-> distinct(c2v_new_i.sym))
  `VY_ASSERT(a_v2c_head_zero, read_valid_q[ReadStages-1] |-> sel_val[0] == '0)
  `VY_ASSERT(a_upd_has_zero, upd_valid_q[UpdStages-1] |-> upd_post_o[upd_dec_o] == '0)

  // A hold word must be written before its retire reads it and must not be
  // overwritten while it waits, which the 192 slots guarantee for R - t <= 157
`ifndef SYNTHESIS
  logic [HoldWords-1:0] hold_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_live_q <= '0;
    end else if (squash_i) begin
      hold_live_q <= '0;
    end else begin
      if (hold_re) begin
        hold_live_q[ret_slot_i] <= 1'b0;
      end
      if (hold_we) begin
        hold_live_q[slot_q[HoldStage]] <= 1'b1;
      end
    end
  end

  `VY_ASSERT(a_hold_free, hold_we |-> !hold_live_q[slot_q[HoldStage]])
  `VY_ASSERT(a_hold_live, hold_re |-> hold_live_q[ret_slot_i])
`endif

endmodule
