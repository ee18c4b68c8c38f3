// Proof harness of the syndrome result from the accumulators of vy_synd_acc to the
// end decision of vy_sched_ctrl. The retire and update streams, the ready queue
// and the output buffer are free inputs.
module vy_synd_acc_harness
  import vy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,

  input logic                  ret_valid_i,
  input edge_t                 ret_i,
  input col_rows_t             ret_rows_i,
  input logic                  upd_valid_i,
  input edge_t                 upd_edge_i,
  input gf_t       [Lanes-1:0] upd_dec_i,

  input logic   [NumProfiles-1:0][RowCntW-1:0] rows_i,
  input logic                                  rdy_valid_i,
  input ready_t                                rdy_i,
  input logic   [    NumTags-1:0]              abort_mark_i,
  input logic                                  obuf_free_i
);

  logic     syn_valid;
  logic     syn_zero;
  logic     kill;
  logic     dec_start;
  logic     dec_end_valid;
  dec_end_t dec_end;

  // Products and accumulators, connected as in vy_synd
  logic                          s2_valid;
  logic                          s2_last;
  logic                          s2_dpar;
  gf_t  [MaxRows-1:0][Lanes-1:0] s2_residue;
  logic [MaxRows-1:0][    Z-1:0] s2_mask;

  vy_synd_prod u_prod (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .squash_i    (kill),
    .ret_valid_i (ret_valid_i),
    .ret_i       (ret_i),
    .ret_rows_i  (ret_rows_i),
    .upd_valid_i (upd_valid_i),
    .upd_edge_i  (upd_edge_i),
    .upd_dec_i   (upd_dec_i),
    .s2_valid_o  (s2_valid),
    .s2_last_o   (s2_last),
    .s2_dpar_o   (s2_dpar),
    .s2_residue_o(s2_residue),
    .s2_mask_o   (s2_mask)
  );

  vy_synd_acc u_acc (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .squash_i    (kill),
    .s2_valid_i  (s2_valid),
    .s2_last_i   (s2_last),
    .s2_dpar_i   (s2_dpar),
    .s2_residue_i(s2_residue),
    .s2_mask_i   (s2_mask),
    .syn_valid_o (syn_valid),
    .syn_zero_o  (syn_zero)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  vy_sched_ctrl u_ctrl (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cfg_i              (cfg_i),
    .rows_i             (rows_i),
    .rdy_valid_i        (rdy_valid_i),
    .rdy_i              (rdy_i),
    .page_release_o     (),
    .page_release_page_o(),
    .dec_start_o        (dec_start),
    .dec_start_tag_o    (),
    .dec_end_valid_o    (dec_end_valid),
    .dec_end_o          (dec_end),
    .wait_release_o     (),
    .wait_release_tag_o (),
    .abort_mark_i       (abort_mark_i),
    .abort_now_i        (abort_mark_i),
    .syn_valid_i        (syn_valid),
    .syn_zero_i         (syn_zero),
    .obuf_free_i        (obuf_free_i),
    .busy_o             (),
    .start_o            (),
    .start_prof_o       (),
    .start_dpar_o       (),
    .kill_o             (kill),
    .prof_o             (),
    .cpage_o            (),
    .gamma_ch_o         (),
    .gamma_c2v_o        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  vy_synd_acc_check u_acc_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .squash_i   (kill),
    .test_i     (u_acc.s3_last_q),
    .test_dpar_i(u_acc.s3_dpar_q),
    .acc_i      (u_acc.acc_q),
    .syn_valid_i(syn_valid),
    .syn_zero_i (syn_zero)
  );

  vy_sched_ctrl_check u_ctrl_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .dec_start_i      (dec_start),
    .syn_valid_i      (syn_valid),
    .syn_zero_i       (syn_zero),
    .dec_end_valid_i  (dec_end_valid),
    .dec_end_success_i(dec_end.success),
    .busy_i           (u_ctrl.busy_q),
    .hold_i           (u_ctrl.hold_q),
    .hold_success_i   (u_ctrl.hold_success_q)
  );

  // Environment: reset first. Iteration ends are at least three cycles apart, as
  // vy_synd_acc asserts in simulation, and syndrome results arrive only while a
  // decode runs and no end decision waits for the output buffer.
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!(u_prod.s1_last_q && (u_prod.s2_last_q || u_acc.s3_last_q)));
    end
    if (rst_ni && syn_valid) begin
      assume (u_ctrl.busy_q && !u_ctrl.hold_q);
    end
  end

  // A zero and a nonzero result, and a success that waits for the output buffer
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_zero_result : cover (syn_valid && syn_zero);
      c_nonzero_result : cover (syn_valid && !syn_zero);
      c_success_held : cover (dec_end_valid && dec_end.success && u_ctrl.hold_q);
    end
  end

endmodule
