// Proof harness of vy_track_pipe: a shadow table and a model of the slot order check
// that every operation starts from the word its block holds in program order.
module vy_track_pipe_harness
  import vy_track_pkg::*;
#(
    parameter  int unsigned Blocks  = 4,
    localparam int unsigned TableAw = (Blocks > 1) ? $clog2(Blocks) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input track_cfg_t cfg_i,
    input logic       sweep_start_i,

    input logic    valley_valid_i,
    input valley_t valley_i,
    input ofs_t    valley_offset_i,

    input logic               res_valid_i,
    input logic [ResultW-1:0] res_i,
    input logic               ev_valid_i,
    input logic [ EventW-1:0] ev_i,

    input logic        fw_valid_i,
    input fw_cmd_e     fw_cmd_i,
    input block_t      fw_block_i,
    input track_word_t tbl_wdata_i,

    input logic   alarm_room_i,
    input logic   alarm_head_valid_i,
    input alarm_t alarm_head_i
);

  `include "vy_assert.svh"

  logic                       busy;
  logic                       sweep_done;
  logic                       res_ready;
  logic                       ev_ready;
  logic                       fw_grant;
  logic                       copy_we;
  logic         [TableAw-1:0] copy_waddr;
  lookup_word_t               copy_wdata;

  /* verilator lint_off PINCONNECTEMPTY */
  vy_track_pipe #(
      .Blocks(Blocks)
  ) u_pipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .busy_o            (busy),
      .sweep_start_i     (sweep_start_i),
      .sweep_done_o      (sweep_done),
      .valley_valid_i    (valley_valid_i),
      .valley_i          (valley_i),
      .valley_offset_i   (valley_offset_i),
      .res_valid_i       (res_valid_i),
      .res_ready_o       (res_ready),
      .res_i             (res_i),
      .ev_valid_i        (ev_valid_i),
      .ev_ready_o        (ev_ready),
      .ev_i              (ev_i),
      .fw_valid_i        (fw_valid_i),
      .fw_cmd_i          (fw_cmd_i),
      .fw_block_i        (fw_block_i),
      .fw_grant_o        (fw_grant),
      .fw_done_o         (),
      .tbl_wdata_i       (tbl_wdata_i),
      .tbl_rdata_o       (),
      .alarm_room_i      (alarm_room_i),
      .alarm_head_valid_i(alarm_head_valid_i),
      .alarm_head_i      (alarm_head_i),
      .alarm_pop_o       (),
      .alarm_raise_o     (),
      .alarm_o           (),
      .op_bad_o          (),
      .copy_we_o         (copy_we),
      .copy_waddr_o      (copy_waddr),
      .copy_wdata_o      (copy_wdata)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Environment
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (fw_cmd_i != fw_cmd_e'(2'd3));
    if (fw_valid_i && fw_cmd_i != FwPop) begin
      assume (32'(fw_block_i) < Blocks);
    end
  end

  // Slot order and sweep, from the ports
  logic                  busy_q;
  logic                  sweep_q;
  logic    [TableAw-1:0] sweep_block_q;
  logic                  sweep_slot;
  logic                  grant;
  logic                  ev_open;
  logic                  entry;
  block_t                block;
  logic                  last;

  result_t               result;
  event_t                event_in;

  assign result     = result_t'(res_i);
  assign event_in   = event_t'(ev_i);
  assign sweep_slot = sweep_q && !valley_valid_i;
  assign grant      = fw_valid_i && !valley_valid_i && !busy_q;
  assign ev_open    = cfg_i.enable && !busy_q && !valley_valid_i && !grant;

  always_comb begin
    entry = 1'b1;
    last  = 1'b0;
    if (valley_valid_i) begin
      block = valley_i.block;
    end else if (sweep_q) begin
      block = block_t'(sweep_block_q);
      last  = 32'(sweep_block_q) == Blocks - 1;
    end else if (grant) begin
      if (fw_cmd_i != FwPop) begin
        block = fw_block_i;
      end else begin
        block = alarm_head_valid_i ? alarm_head_i.block : '0;
      end
    end else if (ev_valid_i && ev_open) begin
      block = event_in.block;
    end else begin
      block = result.block;
      entry = res_valid_i && ev_open && !ev_valid_i;
    end
  end

  // Operations in flight, index 3 is in its update cycle and 4 in its write-back
  logic   [4:1] valid_q;
  logic   [4:1] last_q;
  block_t [4:1] block_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q        <= 1'b1;
      sweep_q       <= 1'b1;
      sweep_block_q <= '0;
      valid_q       <= '0;
    end else begin
      valid_q <= {valid_q[3:1], entry};
      last_q  <= {last_q[3:1], entry && last};
      block_q <= {block_q[3:1], block};
      if (sweep_start_i && !busy_q) begin
        busy_q        <= 1'b1;
        sweep_q       <= 1'b1;
        sweep_block_q <= '0;
      end else begin
        if (valid_q[4] && last_q[4]) begin
          busy_q <= 1'b0;
        end
        if (sweep_slot) begin
          sweep_q       <= 32'(sweep_block_q) != Blocks - 1;
          sweep_block_q <= sweep_block_q + 1'b1;
        end
      end
    end
  end

  `VY_PROVE(a_busy, busy == busy_q)
  `VY_PROVE(a_sweep_state,
            sweep_q == u_pipe.sweep_active_q && sweep_block_q == u_pipe.sweep_block_q)
  `VY_PROVE(a_sweep_done, sweep_done == (valid_q[4] && last_q[4]))
  `VY_PROVE(a_grant, fw_grant == grant)
  `VY_PROVE(a_ev_ready, ev_ready == ev_open)
  `VY_PROVE(a_res_ready, res_ready == (ev_open && !ev_valid_i))

  // Shadow table, written with every word that reaches the table
  track_word_t [Blocks-1:0] shadow_q;
  logic        [Blocks-1:0] known_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else if (copy_we) begin
      known_q[copy_waddr]  <= 1'b1;
      shadow_q[copy_waddr] <= u_pipe.u_table.wdata_i;
    end
  end

  // Writes go only to the block of the operation in its write-back cycle
  logic write_own;

  assign write_own = valid_q[4] && 32'(block_q[4]) < Blocks && copy_waddr == TableAw'(block_q[4]);

  `VY_PROVE(a_write_own, !copy_we || write_own)

  // The update starts from the word of the newest earlier operation on its block,
  // which is the one written back in this same cycle or else the shadow word
  logic                      check;
  logic        [TableAw-1:0] check_addr;
  track_word_t               expected;

  assign check_addr = TableAw'(block_q[3]);
  assign check = valid_q[3] && 32'(block_q[3]) < Blocks;
  assign expected   = (copy_we && copy_waddr == check_addr) ? u_pipe.u_table.wdata_i :
      shadow_q[check_addr];

  `VY_PROVE(
      a_no_lost_update,
      !check || !(known_q[check_addr] || (copy_we && copy_waddr == check_addr)) || u_pipe.start_word == expected)

  // Induction strengthening: the shadow is the table
  for (genvar b = 0; b < Blocks; b++) begin : g_table
    `VY_PROVE(a_shadow, !known_q[b] || shadow_q[b] == u_pipe.u_table.g_flops.mem_q[b])
  end

endmodule
