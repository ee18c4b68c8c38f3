// Valid/ready source with random gaps, driving a fresh random payload while idle.
module vy_track_src
  import vy_tb_pkg::*;
#(
    parameter int unsigned Width  = 32,
    parameter int unsigned Stream = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic             valid_o,
    input  logic             ready_i,
    output logic [Width-1:0] data_o
);

  localparam int unsigned Words = (Width + 31) / 32;

  int unsigned rng = 1;
  longint sent = 0;
  longint last_accept = -1;

  // Gap shape: no gap with busy_percent, else 1 to gap_max cycles, and now and then
  // a long gap of up to long_max cycles
  int unsigned busy_percent = 100;
  int unsigned gap_max = 1;
  int unsigned long_percent = 0;
  int unsigned long_max = 1;

  initial begin
    valid_o = 1'b0;
    data_o  = '0;
  end

  function automatic void seed(int unsigned value);
    rng = seed_for(value, Stream);
  endfunction

  function automatic void set_gaps(int unsigned busy, int unsigned max_gap,
                                   int unsigned long_chance, int unsigned max_long);
    busy_percent = busy;
    gap_max = max_gap == 0 ? 1 : max_gap;
    long_percent = long_chance;
    long_max = max_long == 0 ? 1 : max_long;
  endfunction

  function automatic int unsigned random_gap();
    if (long_percent != 0 && rnd(rng) % 100 < long_percent) return rnd_range(rng, 1, long_max);
    if (rnd(rng) % 100 < busy_percent) return 0;
    return rnd_range(rng, 1, gap_max);
  endfunction

  function automatic logic [Width-1:0] noise();
    logic [32*Words-1:0] value;
    for (int unsigned i = 0; i < Words; i++) value[32*i+:32] = rnd(rng);
    return value[Width-1:0];
  endfunction

  // Entered and left just after a falling edge, like the AXI4-Lite master
  task automatic idle(int unsigned cycles);
    valid_o = 1'b0;
    repeat (cycles) begin
      data_o = noise();
      @(negedge clk_i);
    end
  endtask

  task automatic send(logic [Width-1:0] payload, int unsigned gap);
    bit accepted;
    idle(gap);
    valid_o = 1'b1;
    data_o  = payload;
    do begin
      #1ps;
      accepted = ready_i === 1'b1;
      last_accept = cycle;
      @(negedge clk_i);
    end while (!accepted);
    valid_o = 1'b0;
    data_o  = noise();
    sent++;
    progress();
  endtask

  // Drops a transfer cut short by a killed thread
  function automatic void stop();
    valid_o = 1'b0;
    data_o  = noise();
  endfunction

endmodule
