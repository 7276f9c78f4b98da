// Cover points of every link arbiter, bound into okr_link_arb.
module okr_link_arb_cover
  import okr_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NumVcs-1:0] req_i,
    input logic [NumVcs-1:0] mask_i,
    input logic              valid_o,
    input logic              blocked
);

  `include "okr_assert.svh"

  // CONTENTION
  `OKR_COVER(contend_c, $countones(req_i) > 1)
  `OKR_COVER(all_vcs_c, req_i == '1)

  // DISCARD TURN
  `OKR_COVER(held_pick_c, blocked)
  `OKR_COVER(masked_grant_c, (mask_i != '0) && valid_o)

endmodule
