// Timeout event of the expiring job. The wait release and the end decision reach it
// late in the cycle, so it only compares their tags with the expiring one and picks
// between the two timer outcomes that vy_rrc has already worked out for that job.
module vy_rrc_expire
  import vy_pkg::*;
(
  input logic [TagW-1:0] expire_tag_i,
  input logic            plain_i,
  input logic            retry_i,

  input logic            wait_release_i,
  input logic [TagW-1:0] wait_release_tag_i,
  input logic            dec_end_valid_i,
  input logic [TagW-1:0] dec_end_tag_i,
  input logic            dec_end_emit_i,
  input logic            dec_end_aborted_i,

  output logic timeout_o
);

  // A release of the expiring job ends it only once its read is done, and an end
  // decision moves it only after a decode start in the same cycle, so either one
  // matters only in the case that retry_i covers
  logic retry;

  assign retry = !(wait_release_i && (wait_release_tag_i == expire_tag_i)) &&
      dec_end_valid_i && (dec_end_tag_i == expire_tag_i) && !dec_end_emit_i &&
      !dec_end_aborted_i;
  assign timeout_o = retry ? retry_i : plain_i;

endmodule
