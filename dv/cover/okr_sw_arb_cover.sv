// Cover points of every subswitch arbiter, bound into okr_sw_arb.
module okr_sw_arb_cover #(
    parameter int unsigned N = 8,
    parameter int unsigned KeyW = 9
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [N-1:0]           req_i,
    input logic [N-1:0]           urgent_i,
    input logic [N-1:0][KeyW-1:0] key_i,
    input logic [N-1:0]           hold_i,
    input logic [N-1:0]           oldest
);

  `include "okr_assert.svh"

  // CONTENTION BY PRIORITY TIER
  `OKR_COVER(contend_c, $countones(req_i) > 1)
  `OKR_COVER(all_request_c, req_i == '1)
  `OKR_COVER(urgent_contend_c, $countones(req_i) > 1 && (req_i & urgent_i) != '0)
  `OKR_COVER(two_urgent_c, $countones(req_i & urgent_i) > 1)
  `OKR_COVER(age_tie_c, $countones(oldest) > 1)
  `OKR_COVER(age_tie_hold_c, $countones(oldest) > 1 && (oldest & hold_i) != '0)

endmodule
