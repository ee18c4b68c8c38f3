// Read and wait timers of every job. Both count while the job waits for or loads its
// read, the read timer only while the input is free for that job, and both restart
// with each new read and stop at their maximum. The limits are checked in vy_rrc,
// next to the choice of the one job that expires in a cycle.
module vy_rrc_timer
  import vy_pkg::*;
#(
  parameter int unsigned Tags   = NumTags,
  parameter int unsigned TimerW = 32
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [Tags-1:0] restart_i,
  input logic [Tags-1:0] reading_i,

  input logic            in_stall_i,
  input logic            in_busy_i,
  input logic [TagW-1:0] in_tag_i,

  output logic [Tags-1:0][TimerW-1:0] read_timer_o,
  output logic [Tags-1:0][TimerW-1:0] wait_timer_o
);

  `include "vy_assert.svh"

  logic [Tags-1:0][TimerW-1:0] read_timer_q;
  logic [Tags-1:0][TimerW-1:0] read_timer_d;
  logic [Tags-1:0][TimerW-1:0] wait_timer_q;
  logic [Tags-1:0][TimerW-1:0] wait_timer_d;

  // Read timer frozen while the input stalls or carries another read
  always_comb begin
    read_timer_d = read_timer_q;
    wait_timer_d = wait_timer_q;
    for (int unsigned t = 0; t < Tags; t++) begin
      if (restart_i[t]) begin
        read_timer_d[t] = '0;
        wait_timer_d[t] = '0;
      end else if (reading_i[t]) begin
        if (wait_timer_q[t] != '1) begin
          wait_timer_d[t] = wait_timer_q[t] + 1'b1;
        end
        if (!in_stall_i && !(in_busy_i && (in_tag_i != TagW'(t))) && (read_timer_q[t] != '1)) begin
          read_timer_d[t] = read_timer_q[t] + 1'b1;
        end
      end
    end
  end

  // Meaningful only while the job reads, and restarted before that
  always_ff @(posedge clk_i) begin
    read_timer_q <= read_timer_d;
    wait_timer_q <= wait_timer_d;
  end

  assign read_timer_o = read_timer_q;
  assign wait_timer_o = wait_timer_q;

`ifndef SYNTHESIS
  // The read timer stops more often than the wait timer and restarts with it
  logic [Tags-1:0] timer_ok;

  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      timer_ok[t] = !reading_i[t] || (read_timer_q[t] <= wait_timer_q[t]);
    end
  end

  `VY_ASSERT(a_read_within_wait, timer_ok == '1)
`endif

endmodule
