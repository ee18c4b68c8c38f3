// Formal harness of vy_regs: AXI4-Lite master assumptions, response tracking and a
// shadow of one profile entry
module vy_regs_fv
  import vy_pkg::*;
  import vy_regs_pkg::*;
#(
  // Longest run of commit-engine reads on the table port, 0 for no limit
  parameter int unsigned BusyMax = 0
) (
  input logic clk_i,
  input logic rst_ni,

  input logic              s_axil_awvalid_i,
  input logic [AxilAw-1:0] s_axil_awaddr_i,
  input logic              s_axil_wvalid_i,
  input logic [AxilDw-1:0] s_axil_wdata_i,
  input logic [       3:0] s_axil_wstrb_i,
  input logic              s_axil_bready_i,
  input logic              s_axil_arvalid_i,
  input logic [AxilAw-1:0] s_axil_araddr_i,
  input logic              s_axil_rready_i,

  input logic                         prof_rd_en_i,
  input logic         [    ProfW-1:0] prof_rd_prof_i,
  input logic         [     RowW-1:0] prof_rd_row_i,
  input logic         [    EdgeW-1:0] prof_rd_edge_i,
  input logic                         commit_done_i,
  input commit_err_e                  commit_err_i,
  input prof_timing_t                 commit_timing_i,
  input logic                         job_create_i,
  input logic         [    ProfW-1:0] job_create_prof_i,
  input logic                         job_release_i,
  input logic         [    ProfW-1:0] job_release_prof_i,
  input logic         [NumEvents-1:0] event_i,
  input logic                         busy_i,
  input logic         [       TagW:0] live_jobs_i,

  // The shadowed word address, held for the whole trace
  input logic [AxilAw-1:2] shadow_addr_i
);

  `include "vy_assert.svh"

  localparam int unsigned EntryW = $bits(prof_entry_t);
  localparam int unsigned TableAw = $clog2(NumProfiles * MaxRows * MaxDeg);
  localparam logic [AxilDw-1:0] EntryMask = AxilDw'({EntryW{1'b1}});
  localparam int unsigned AgeW = 8;

  logic                                                  s_axil_awready;
  logic                                                  s_axil_wready;
  logic                                                  s_axil_bvalid;
  logic        [            1:0]                         s_axil_bresp;
  logic                                                  s_axil_arready;
  logic                                                  s_axil_rvalid;
  logic        [     AxilDw-1:0]                         s_axil_rdata;
  logic        [            1:0]                         s_axil_rresp;
  cfg_t                                                  cfg;
  logic        [NumProfiles-1:0]                         prof_valid;
  logic        [NumProfiles-1:0][RowCntW-1:0]            prof_rows;
  logic        [NumProfiles-1:0][MaxRows-1:0][EdgeW-1:0] prof_deg;
  prof_entry_t                                           prof_rd_data;
  logic                                                  commit_req;
  logic        [      ProfW-1:0]                         commit_prof;
  logic                                                  abort_valid;
  logic                                                  abort_all;
  logic        [       TagW-1:0]                         abort_tag;
  logic                                                  irq;

  vy_regs u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .s_axil_awvalid_i  (s_axil_awvalid_i),
    .s_axil_awready_o  (s_axil_awready),
    .s_axil_awaddr_i   (s_axil_awaddr_i),
    .s_axil_wvalid_i   (s_axil_wvalid_i),
    .s_axil_wready_o   (s_axil_wready),
    .s_axil_wdata_i    (s_axil_wdata_i),
    .s_axil_wstrb_i    (s_axil_wstrb_i),
    .s_axil_bvalid_o   (s_axil_bvalid),
    .s_axil_bready_i   (s_axil_bready_i),
    .s_axil_bresp_o    (s_axil_bresp),
    .s_axil_arvalid_i  (s_axil_arvalid_i),
    .s_axil_arready_o  (s_axil_arready),
    .s_axil_araddr_i   (s_axil_araddr_i),
    .s_axil_rvalid_o   (s_axil_rvalid),
    .s_axil_rready_i   (s_axil_rready_i),
    .s_axil_rdata_o    (s_axil_rdata),
    .s_axil_rresp_o    (s_axil_rresp),
    .cfg_o             (cfg),
    .prof_valid_o      (prof_valid),
    .prof_rows_o       (prof_rows),
    .prof_deg_o        (prof_deg),
    .prof_rd_en_i      (prof_rd_en_i),
    .prof_rd_prof_i    (prof_rd_prof_i),
    .prof_rd_row_i     (prof_rd_row_i),
    .prof_rd_edge_i    (prof_rd_edge_i),
    .prof_rd_data_o    (prof_rd_data),
    .commit_req_o      (commit_req),
    .commit_prof_o     (commit_prof),
    .commit_done_i     (commit_done_i),
    .commit_err_i      (commit_err_i),
    .commit_timing_i   (commit_timing_i),
    .job_create_i      (job_create_i),
    .job_create_prof_i (job_create_prof_i),
    .job_release_i     (job_release_i),
    .job_release_prof_i(job_release_prof_i),
    .abort_valid_o     (abort_valid),
    .abort_all_o       (abort_all),
    .abort_tag_o       (abort_tag),
    .event_i           (event_i),
    .busy_i            (busy_i),
    .live_jobs_i       (live_jobs_i),
    .irq_o             (irq)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // AXI4-Lite master: valids low in reset, request held until ready
  always @(posedge clk_i) begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assume (shadow_addr_i == $past(shadow_addr_i));
    if (!rst_ni) begin
      assume (!s_axil_awvalid_i && !s_axil_wvalid_i && !s_axil_arvalid_i);
    end
    if (rst_ni && $past(rst_ni && s_axil_awvalid_i && !s_axil_awready)) begin
      assume (s_axil_awvalid_i && (s_axil_awaddr_i == $past(s_axil_awaddr_i)));
    end
    if (rst_ni && $past(rst_ni && s_axil_wvalid_i && !s_axil_wready)) begin
      assume (s_axil_wvalid_i && (s_axil_wdata_i == $past(s_axil_wdata_i)));
    end
    if (rst_ni && $past(rst_ni && s_axil_arvalid_i && !s_axil_arready)) begin
      assume (s_axil_arvalid_i && (s_axil_araddr_i == $past(s_axil_araddr_i)));
    end
  end

  // The shadow is a profile entry
  always @(posedge clk_i) begin
    assume ((shadow_addr_i[15:12] == 4'h1) && (shadow_addr_i[6:2] < EdgeW'(MaxDeg)));
  end

  // Commit-engine reads come in runs of at most BusyMax cycles
  logic [AgeW-1:0] busy_run_q;

  always @(posedge clk_i) begin
    busy_run_q <= prof_rd_en_i ? busy_run_q + 1'b1 : '0;
    if (BusyMax != 0) begin
      assume (!(prof_rd_en_i && (busy_run_q >= AgeW'(BusyMax))));
    end
  end

  // Handshakes
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;

  assign aw_hs = s_axil_awvalid_i && s_axil_awready;
  assign w_hs  = s_axil_wvalid_i && s_axil_wready;
  assign b_hs  = s_axil_bvalid && s_axil_bready_i;
  assign ar_hs = s_axil_arvalid_i && s_axil_arready;
  assign r_hs  = s_axil_rvalid && s_axil_rready_i;

  // The open write and the open read
  logic              aw_got_q;
  logic              w_got_q;
  logic [AxilAw-1:2] wr_addr_q;
  logic [AxilDw-1:0] wr_data_q;
  logic              rd_got_q;
  logic [AxilAw-1:2] rd_addr_q;
  logic              wr_shadow;
  logic              rd_shadow;
  logic              wr_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_got_q  <= 1'b0;
      w_got_q   <= 1'b0;
      wr_addr_q <= '0;
      wr_data_q <= '0;
      rd_got_q  <= 1'b0;
      rd_addr_q <= '0;
    end else begin
      if (aw_hs) begin
        aw_got_q  <= 1'b1;
        wr_addr_q <= s_axil_awaddr_i[AxilAw-1:2];
      end
      if (w_hs) begin
        w_got_q   <= 1'b1;
        wr_data_q <= s_axil_wdata_i;
      end
      if (b_hs) begin
        aw_got_q <= 1'b0;
        w_got_q  <= 1'b0;
      end
      if (ar_hs) begin
        rd_got_q  <= 1'b1;
        rd_addr_q <= s_axil_araddr_i[AxilAw-1:2];
      end
      if (r_hs) begin
        rd_got_q <= 1'b0;
      end
    end
  end

  assign wr_full   = aw_got_q && w_got_q;
  assign wr_shadow = wr_addr_q == shadow_addr_i;
  assign rd_shadow = rd_addr_q == shadow_addr_i;

  // Shadow of the entry, written by every write to it that is answered OKAY. The
  // table is not reset, so the entry is unknown until its first write.
  logic              shadow_known_q;
  logic [AxilDw-1:0] shadow_q;
  logic              wr_lands;
  logic              shadow_known;
  logic [AxilDw-1:0] shadow_now;

  assign wr_lands     = s_axil_bvalid && (s_axil_bresp == RespOkay) && wr_full && wr_shadow;
  assign shadow_known = shadow_known_q || wr_lands;
  assign shadow_now   = wr_lands ? (wr_data_q & EntryMask) : shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_known_q <= 1'b0;
      shadow_q       <= '0;
    end else begin
      shadow_known_q <= shadow_known;
      shadow_q       <= shadow_now;
    end
  end

  // Expected data of an open read of the entry: the shadow at its acceptance, and
  // a write accepted in an earlier cycle but not yet answered still counts
  logic              exp_known_q;
  logic [AxilDw-1:0] exp_q;
  logic              exp_wait_q;
  logic              exp_known;
  logic [AxilDw-1:0] exp_now;

  assign exp_known = exp_known_q || (exp_wait_q && wr_lands);
  assign exp_now   = (exp_wait_q && wr_lands) ? (wr_data_q & EntryMask) : exp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_known_q <= 1'b0;
      exp_q       <= '0;
      exp_wait_q  <= 1'b0;
    end else if (ar_hs) begin
      exp_known_q <= shadow_known;
      exp_q       <= shadow_now;
      exp_wait_q  <= wr_full && wr_shadow && !s_axil_bvalid;
    end else begin
      exp_known_q <= exp_known;
      exp_q       <= exp_now;
      if (s_axil_bvalid) begin
        exp_wait_q <= 1'b0;
      end
    end
  end

  // Read ordering: a read returns the value at its acceptance, and a write accepted
  // in an earlier cycle but not yet answered then has its B in the next cycle
  logic shadow_r;
  logic read_ok;

  assign shadow_r = s_axil_rvalid && rd_got_q && rd_shadow;
  assign read_ok  = (s_axil_rdata == exp_now) && (s_axil_rresp == RespOkay);

  `VY_PROVE(a_read_old, !(shadow_r && exp_known) || read_ok)
  `VY_PROVE(a_b_first, !exp_wait_q || s_axil_bvalid)
  // Unlisted entry bits read 0
  `VY_PROVE(a_entry_bits, !shadow_r || ((s_axil_rdata & ~EntryMask) == '0))

  // Progress: BVALID at most 2 cycles and RVALID at most 3 cycles after acceptance,
  // plus the cycles the commit engine keeps the table port
  logic [AgeW-1:0] wr_age_q;
  logic [AgeW-1:0] rd_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_age_q <= '0;
      rd_age_q <= '0;
    end else begin
      wr_age_q <= (wr_full && !s_axil_bvalid) ? wr_age_q + 1'b1 : '0;
      rd_age_q <= (rd_got_q && !s_axil_rvalid) ? rd_age_q + 1'b1 : '0;
    end
  end

  `VY_PROVE(a_write_progress, (BusyMax == 0) || (wr_age_q <= AgeW'(BusyMax + 1)))
  `VY_PROVE(a_read_progress, (BusyMax == 0) || (rd_age_q <= AgeW'(BusyMax + 2)))

  // Induction strengthening: the harness and the slave agree on open requests, and
  // the table holds the shadow
  logic [TableAw-1:0] shadow_index;
  logic [ EntryW-1:0] shadow_word;

  assign shadow_index = TableAw'(MaxDeg * {shadow_addr_i[11:10], shadow_addr_i[9:7]} +
                                 shadow_addr_i[6:2]);
  assign shadow_word = u_regs.u_file.u_table.g_flops.mem_q[shadow_index];

  `VY_PROVE(a_inv_aw, aw_got_q == (u_regs.u_axil.aw_pend_q || s_axil_bvalid))
  `VY_PROVE(a_inv_w, w_got_q == (u_regs.u_axil.w_pend_q || s_axil_bvalid))
  `VY_PROVE(a_inv_wdata, !w_got_q || (u_regs.u_axil.w_data_q == wr_data_q))
  `VY_PROVE(a_inv_waddr, !aw_got_q || (u_regs.u_axil.aw_req_q == decode_req(wr_addr_q)))
  `VY_PROVE(a_inv_ar,
            rd_got_q == (u_regs.u_axil.ar_pend_q || u_regs.u_axil.ar_ram_q || s_axil_rvalid))
  `VY_PROVE(a_inv_raddr, !rd_got_q || (u_regs.u_axil.ar_req_q == decode_req(rd_addr_q)))
  `VY_PROVE(a_inv_table, !shadow_known || (AxilDw'(shadow_word) == shadow_now))
  logic shadow_open;

  assign shadow_open = rd_got_q && rd_shadow && exp_known;

  `VY_PROVE(a_inv_pending,
            !(shadow_open && u_regs.u_axil.ar_pend_q) || (AxilDw'(shadow_word) == exp_now))
  `VY_PROVE(a_inv_ram_out,
            !(shadow_open && u_regs.u_axil.ar_ram_q) || (u_regs.u_file.table_rdata_o == exp_now))

  // Unused outputs
  logic unused_outputs;
  assign unused_outputs = ^{cfg, prof_valid, prof_rows, prof_deg, prof_rd_data, commit_req,
                            commit_prof, abort_valid, abort_all, abort_tag, irq};

endmodule
