// Alarm queue of the tracker, a FIFO of AlarmDepth entries in flops. The pipeline
// raises alarms at the tail and firmware pops the head through ALARM_POP. We decide
// a push on the count of the current cycle only, so a pop in the same cycle never
// makes room for an alarm, and an alarm that finds the queue full is dropped.
module vy_track_alarm
  import vy_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   raise_i,
    input alarm_t alarm_i,
    input logic   pop_i,

    output logic                     room_o,
    output logic                     head_valid_o,
    output alarm_t                   head_o,
    output logic   [AlarmLevelW-1:0] level_o,
    output logic                     pushed_o,
    output logic                     dropped_o
);

  `include "vy_assert.svh"

  // verilator lint_off SYNCASYNCNET  // rst_ni also disables the assertions, that use is not a flop

  localparam int unsigned PtrW = $clog2(AlarmDepth);
  localparam int unsigned CountW = $clog2(AlarmDepth + 1);

  alarm_t [AlarmDepth-1:0] entries_q;
  logic   [      PtrW-1:0] head_q;
  logic   [      PtrW-1:0] tail_q;
  logic   [    CountW-1:0] count_q;
  logic   [    CountW-1:0] count_d;
  logic                    full;
  logic                    take;

  // Push, pop and next count
  assign full = count_q == CountW'(AlarmDepth);
  assign pushed_o = raise_i && !full;
  assign dropped_o = raise_i && full;
  assign take = pop_i && head_valid_o;
  assign count_d = count_q + CountW'(pushed_o) - CountW'(take);
  assign room_o = count_d < CountW'(AlarmDepth);

  assign head_valid_o = count_q != '0;
  assign head_o = entries_q[head_q];
  assign level_o = AlarmLevelW'(count_q);

  // Entries are reset too, so the head never carries an unknown value into the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      head_q    <= '0;
      tail_q    <= '0;
      count_q   <= '0;
    end else begin
      if (pushed_o) begin
        entries_q[tail_q] <= alarm_i;
        tail_q            <= tail_q + 1'b1;
      end
      if (take) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_d;
    end
  end

  // The pointers wrap on their own
  `VY_ASSERT_INIT(a_depth_pow2, AlarmDepth == (1 << PtrW))
  `VY_ASSERT_INIT(a_level_width, AlarmDepth < (1 << AlarmLevelW))

  // Count in range and in step with the pointers
  `VY_PROVE(a_count_range, count_q <= CountW'(AlarmDepth))
  `VY_PROVE(a_count_ptrs, PtrW'(tail_q - head_q) == PtrW'(count_q))

endmodule
