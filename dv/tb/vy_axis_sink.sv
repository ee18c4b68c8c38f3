// Output stream sink with optional random back-pressure.
module vy_axis_sink
  import vy_pkg::*;
  import vy_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic             tvalid_i,
    output logic             tready_o,
    input  logic [AxisW-1:0] tdata_i,
    input  logic             tlast_i,
    input  logic             tuser_i
);

  localparam int unsigned Densities[4] = '{10, 50, 90, 100};

  int unsigned             rng = 0;
  int                      stall_left = 0;
  int                      burst_left = 0;
  int unsigned             ready_percent = 0;

  logic        [AxisW-1:0] payload            [$];
  longint                  first_beat = 0;
  bit                      first_seen = 0;
  int                      beats_accepted = 0;
  longint                  status_cycle = -1;

  logic                    valid_q = '0;
  logic                    ready_q = '0;
  logic        [AxisW-1:0] data_q = '0;
  logic                    last_q = '0;
  logic                    user_q = '0;

  // Fixed ready density: ready is high in each cycle with the given chance, from a
  // stream of its own
  int unsigned             fixed_permille = 0;
  int unsigned             fixed_rng = 0;

  function automatic void seed(int unsigned value);
    rng = seed_for(value, 5);
  endfunction

  function automatic void fixed_ready(int unsigned permille, int unsigned value);
    fixed_permille = permille;
    fixed_rng = seed_for(value, 7);
  endfunction

  initial tready_o = 1'b0;

  // Ready pattern: bursts of random density and, now and then, a long stall
  function automatic logic next_ready();
    if (out_hold) return 1'b0;
    if (out_hold_last && tvalid_i === 1'b1 && tlast_i === 1'b1) return 1'b0;
    if (!out_ready_random) return 1'b1;
    if (fixed_permille != 0) return rnd(fixed_rng) % 1000 < fixed_permille;
    if (stall_left > 0) begin
      stall_left--;
      return 1'b0;
    end
    if (burst_left == 0) begin
      burst_left = int'(rnd_range(rng, 8, 200));
      ready_percent = Densities[rnd(rng)%4];
      if (rnd(rng) % 16 == 0) stall_left = int'(rnd_range(rng, 50, 400));
    end else begin
      burst_left--;
    end
    return rnd(rng) % 100 < ready_percent;
  endfunction

  // Ready is driven 1 ps after the falling edge, after any script action of that edge,
  // so that an OUT action changes ready in the cycle in which it runs
  always @(negedge clk_i) begin
    #1ps;
    tready_o = next_ready();
    if (!rst_ni) begin
      if (tvalid_i !== 1'b0) fail("m_axis_tvalid_o not low during reset");
      valid_q = 1'b0;
      first_seen = 1'b0;
      payload.delete();
    end else begin
      if ($isunknown(tvalid_i)) fail("m_axis_tvalid_o unknown");
      if (valid_q && !ready_q) begin
        if (tvalid_i !== 1'b1) fail("m_axis_tvalid_o dropped before the beat was accepted");
        else if (tdata_i !== data_q || tlast_i !== last_q || tuser_i !== user_q)
          fail($sformatf(
               "output beat changed under back-pressure: 0x%032h -> 0x%032h", data_q, tdata_i));
      end

      if (tvalid_i === 1'b1 && !first_seen) begin
        first_seen = 1'b1;
        first_beat = cycle;
      end

      if (tvalid_i === 1'b1 && tready_o) accept_beat();

      valid_q = tvalid_i;
      ready_q = tready_o;
      data_q  = tdata_i;
      last_q  = tlast_i;
      user_q  = tuser_i;
    end
  end

  function automatic void final_check();
    if (first_seen)
      fail($sformatf("output packet left unfinished after %0d payload beats", payload.size()));
  endfunction

  function automatic void accept_beat();
    beats_accepted++;
    progress();
    if ($isunknown({tdata_i, tlast_i, tuser_i}))
      fail($sformatf("output beat %0d of a packet has unknown bits", payload.size()));
    if (tlast_i !== tuser_i)
      fail($sformatf(
           "output beat %0d: TLAST %b and TUSER %b differ", payload.size(), tlast_i, tuser_i));
    if (tlast_i === 1'b1) begin
      packet_seen_t packet;
      packet.status = tdata_i;
      packet.tag = int'(tdata_i[TagW-1:0]);
      packet.nbeats = payload.size();
      packet.first_beat = first_beat;
      packet.last_beat = cycle;
      status_cycle = cycle;
      vy_scoreboard::check_packet(packet, payload);
      packets_by_tag[packet.tag]++;
      payload.delete();
      first_seen = 1'b0;
    end else begin
      payload.push_back(tdata_i);
    end
  endfunction

endmodule
