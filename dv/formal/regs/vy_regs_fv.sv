// Formal harness of vy_regs: AXI4-Lite master assumptions, response tracking and a
// shadow of one read-write register or profile entry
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
  localparam logic [AxilDw-1:0] DegMask = AxilDw'({EdgeW{1'b1}});
  localparam logic [AxilDw-1:0] RowsMask = AxilDw'({RowCntW{1'b1}});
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
  logic init_q;

  initial begin
    init_q = 1'b1;
  end

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // AXI4-Lite master: valids low in reset, request held until ready
  always @(posedge clk_i) begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (shadow_addr_i == $past(shadow_addr_i));
    end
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

  // Readable fields of the read-write registers and the reset values that
  // interface.rst gives. Profile rows, degrees and entries have none.
  logic              shadow_table;
  logic              shadow_block;
  logic [AxilDw-1:0] shadow_mask;
  logic              reset_known;
  logic [AxilDw-1:0] reset_value;

  assign shadow_table = {shadow_addr_i[15:12], 12'd0} == 16'h1000;
  assign shadow_block = {shadow_addr_i[15:7], 7'd0} == 16'h0100;

  always_comb begin
    shadow_mask = '0;
    reset_known = 1'b1;
    reset_value = '0;
    if (shadow_table) begin
      reset_known = 1'b0;
      if (32'(shadow_addr_i[6:2]) < MaxDeg) begin
        shadow_mask = EntryMask;
      end else if (shadow_addr_i[6:2] == 5'd31) begin
        shadow_mask = DegMask;
      end
    end else if (shadow_block) begin
      reset_known = 1'b0;
      if (shadow_addr_i[4:2] == 3'd0) begin
        shadow_mask = RowsMask;
      end
    end else begin
      unique case ({
        shadow_addr_i, 2'b00
      })
        AddrCtrl:        shadow_mask = 32'h0000_0F01;
        AddrIrqEnable:   shadow_mask = 32'h0000_000F;
        AddrGamma: begin
          shadow_mask = 32'h0000_3F3F;
          reset_value = 32'h0000_0808;
        end
        AddrIterMax: begin
          shadow_mask = 32'h003F_3F3F;
          reset_value = 32'h000A_0A0A;
        end
        AddrReadTimeout: shadow_mask = 32'hFFFF_FFFF;
        AddrWaitLimit:   shadow_mask = 32'hFFFF_FFFF;
        AddrOfsStep1:    shadow_mask = 32'h00FF_FFFF;
        AddrOfsStep2Lo:  shadow_mask = 32'hFFFF_FFFF;
        AddrOfsStep2Hi:  shadow_mask = 32'h00FF_FFFF;
        AddrLlrStep0: begin
          shadow_mask = 32'h0000_3F3F;
          reset_value = 32'h0000_3010;
        end
        AddrLlrStep1: begin
          shadow_mask = 32'h3F3F_3F3F;
          reset_value = 32'h2838_0818;
        end
        AddrLlrStep2Lo: begin
          shadow_mask = 32'h3F3F_3F3F;
          reset_value = 32'h040C_141C;
        end
        AddrLlrStep2Hi: begin
          shadow_mask = 32'h3F3F_3F3F;
          reset_value = 32'h242C_343C;
        end
        default:         shadow_mask = '0;
      endcase
    end
  end

  always @(posedge clk_i) begin
    assume (shadow_mask != '0);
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

  // Shadow of the register, written by every write to it that is answered OKAY.
  // Without a reset value it is unknown until the first write.
  logic              shadow_known_q;
  logic [AxilDw-1:0] shadow_q;
  logic              wr_lands;
  logic              shadow_known;
  logic [AxilDw-1:0] shadow_now;

  assign wr_lands     = s_axil_bvalid && (s_axil_bresp == RespOkay) && wr_full && wr_shadow;
  assign shadow_known = shadow_known_q || wr_lands;
  assign shadow_now   = wr_lands ? (wr_data_q & shadow_mask) : shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_known_q <= reset_known;
      shadow_q       <= reset_value;
    end else begin
      shadow_known_q <= shadow_known;
      shadow_q       <= shadow_now;
    end
  end

  // Expected data of an open read of the register: the shadow at its acceptance, and
  // a write accepted in an earlier cycle but not yet answered still counts
  logic              exp_known_q;
  logic [AxilDw-1:0] exp_q;
  logic              exp_wait_q;
  logic              exp_known;
  logic [AxilDw-1:0] exp_now;

  assign exp_known = exp_known_q || (exp_wait_q && wr_lands);
  assign exp_now   = (exp_wait_q && wr_lands) ? (wr_data_q & shadow_mask) : exp_q;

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
  // Unlisted bits read 0
  `VY_PROVE(a_field_bits, !shadow_r || ((s_axil_rdata & ~shadow_mask) == '0))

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
  // the register or the table holds the shadow
  logic [TableAw-1:0] shadow_index;
  logic [ AxilDw-1:0] shadow_state;

  assign shadow_index = TableAw'(MaxDeg * {shadow_addr_i[11:10], shadow_addr_i[9:7]} +
                                 shadow_addr_i[6:2]);

  always_comb begin
    shadow_state = '0;
    if (shadow_table && (shadow_mask == EntryMask)) begin
      shadow_state = AxilDw'(u_regs.u_file.u_table.g_flops.mem_q[shadow_index]);
    end else if (shadow_table) begin
      shadow_state = AxilDw'(u_regs.u_file.prof_deg_q[shadow_addr_i[11:10]][shadow_addr_i[9:7]]);
    end else if (shadow_block) begin
      shadow_state = AxilDw'(u_regs.u_file.prof_rows_q[shadow_addr_i[6:5]]);
    end else begin
      unique case ({
        shadow_addr_i, 2'b00
      })
        AddrCtrl: begin
          shadow_state[0]    = u_regs.u_file.enable_q;
          shadow_state[11:8] = u_regs.u_file.epoch_q;
        end
        AddrIrqEnable: shadow_state[3:0] = u_regs.u_file.irq_enable_q;
        AddrGamma: begin
          shadow_state[5:0]  = u_regs.u_file.gamma_ch_q;
          shadow_state[13:8] = u_regs.u_file.gamma_c2v_q;
        end
        AddrIterMax: begin
          for (int k = 0; k < 3; k++) begin
            shadow_state[8*k+:6] = u_regs.u_file.iter_max_q[k];
          end
        end
        AddrReadTimeout: shadow_state = u_regs.u_file.read_timeout_q;
        AddrWaitLimit: shadow_state = u_regs.u_file.wait_limit_q;
        AddrOfsStep1: shadow_state[23:0] = u_regs.u_file.ofs_step1_q;
        AddrOfsStep2Lo: shadow_state = u_regs.u_file.ofs_step2_q[3:0];
        AddrOfsStep2Hi: shadow_state[23:0] = u_regs.u_file.ofs_step2_q[6:4];
        AddrLlrStep0: begin
          for (int k = 0; k < 2; k++) begin
            shadow_state[8*k+:6] = u_regs.u_file.llr_step0_q[k];
          end
        end
        AddrLlrStep1: begin
          for (int k = 0; k < 4; k++) begin
            shadow_state[8*k+:6] = u_regs.u_file.llr_step1_q[k];
          end
        end
        AddrLlrStep2Lo: begin
          for (int k = 0; k < 4; k++) begin
            shadow_state[8*k+:6] = u_regs.u_file.llr_step2_q[k];
          end
        end
        AddrLlrStep2Hi: begin
          for (int k = 0; k < 4; k++) begin
            shadow_state[8*k+:6] = u_regs.u_file.llr_step2_q[4+k];
          end
        end
        default: shadow_state = '0;
      endcase
    end
  end

  `VY_PROVE(a_inv_aw, aw_got_q == (u_regs.u_axil.aw_pend_q || s_axil_bvalid))
  `VY_PROVE(a_inv_w, w_got_q == (u_regs.u_axil.w_pend_q || s_axil_bvalid))
  `VY_PROVE(a_inv_wdata, !w_got_q || (u_regs.u_axil.w_data_q == wr_data_q))
  `VY_PROVE(a_inv_waddr, !aw_got_q || (u_regs.u_axil.aw_req_q == decode_req(wr_addr_q)))
  `VY_PROVE(a_inv_ar,
            rd_got_q == (u_regs.u_axil.ar_pend_q || u_regs.u_axil.ar_ram_q || s_axil_rvalid))
  `VY_PROVE(a_inv_raddr, !rd_got_q || (u_regs.u_axil.ar_req_q == decode_req(rd_addr_q)))
  `VY_PROVE(a_inv_state, !shadow_known || (shadow_state == shadow_now))
  logic shadow_open;

  assign shadow_open = rd_got_q && rd_shadow && exp_known;

  `VY_PROVE(a_inv_pending, !(shadow_open && u_regs.u_axil.ar_pend_q) || (shadow_state == exp_now))
  `VY_PROVE(a_inv_ram_out,
            !(shadow_open && u_regs.u_axil.ar_ram_q) || (u_regs.u_file.table_rdata_o == exp_now))

  // Unused outputs
  logic unused_outputs;
  assign unused_outputs = ^{cfg, prof_valid, prof_rows, prof_deg, prof_rd_data, commit_req,
                            commit_prof, abort_valid, abort_all, abort_tag, irq};

endmodule
