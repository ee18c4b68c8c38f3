// Response sink with random back-pressure and protocol checks on the valid side.
module vy_track_sink
  import vy_tb_pkg::*;
#(
    parameter int unsigned Width  = 32,
    parameter int unsigned Stream = 7
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    output logic             ready_o,
    input  logic [Width-1:0] data_i
);

  typedef enum int unsigned {
    ReadyHigh,
    ReadyLow,
    ReadyRandom
  } mode_e;

  int unsigned rng = 1;
  mode_e mode = ReadyHigh;
  longint taken = 0;

  // Random mode: ready high with high_percent, and in a cycle with long_permille a
  // stall of long_min to long_max cycles starts
  int unsigned high_percent = 50;
  int unsigned long_permille = 0;
  int unsigned long_min = 1;
  int unsigned long_max = 1;
  int unsigned stall_left = 0;

  initial ready_o = 1'b0;

  function automatic void seed(int unsigned value);
    rng = seed_for(value, Stream);
  endfunction

  function automatic void set_high();
    mode = ReadyHigh;
  endfunction

  function automatic void set_low();
    mode = ReadyLow;
  endfunction

  function automatic void set_random(int unsigned high, int unsigned long_chance,
                                     int unsigned min_long, int unsigned max_long);
    mode = ReadyRandom;
    high_percent = high;
    long_permille = long_chance;
    long_min = min_long == 0 ? 1 : min_long;
    long_max = max_long < long_min ? long_min : max_long;
    stall_left = 0;
  endfunction

  always @(negedge clk_i) begin
    case (mode)
      ReadyHigh: ready_o = 1'b1;
      ReadyLow:  ready_o = 1'b0;
      default: begin
        if (stall_left == 0 && long_permille != 0 && rnd(rng) % 1000 < long_permille)
          stall_left = rnd_range(rng, long_min, long_max);
        if (stall_left != 0) begin
          stall_left--;
          ready_o = 1'b0;
        end else begin
          ready_o = rnd(rng) % 100 < high_percent;
        end
      end
    endcase
  end

  // Valid held with its data until accepted, and low in reset
  logic             held_q = 1'b0;
  logic [Width-1:0] data_q = '0;

  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      if (valid_i !== 1'b0) fail("lookup response valid not low in reset");
      held_q <= 1'b0;
    end else begin
      if ($isunknown(valid_i)) fail("lookup response valid unknown");
      if (held_q && (valid_i !== 1'b1 || data_i !== data_q))
        fail($sformatf(
             "lookup response dropped or changed before it was accepted (0x%0h, was 0x%0h)",
             data_i,
             data_q
             ));
      if (valid_i === 1'b1 && ready_o) taken <= taken + 1;
      held_q <= valid_i === 1'b1 && !ready_o;
      data_q <= data_i;
    end
  end

endmodule
