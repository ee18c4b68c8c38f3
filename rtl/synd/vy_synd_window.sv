// Places the sixteen lane values of a window into the 64 positions of a column.
// Lane k lands on position (start + k) mod 64, so a position's lane depends only
// on the position mod 16 and the value is given once per residue with a mask.
module vy_synd_window
  import vy_pkg::*;
(
  input  logic [ IdxW-1:0] start_i,
  input  gf_t  [Lanes-1:0] lane_i,
  output gf_t  [Lanes-1:0] residue_o,
  output logic [    Z-1:0] mask_o
);

  `include "vy_assert.svh"

  localparam int unsigned LaneW = $clog2(Lanes);

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      logic [LaneW-1:0] lane;
      lane = LaneW'(j) - start_i[LaneW-1:0];
      residue_o[j] = lane_i[lane];
    end

    for (int unsigned i = 0; i < Z; i++) begin
      logic [IdxW-1:0] distance;
      distance  = IdxW'(i) - start_i;
      mask_o[i] = distance < IdxW'(Lanes);
    end
  end

  `VY_ASSERT_INIT(a_window_geometry, Z == 4 * Lanes && IdxW == $clog2(Z))

endmodule
