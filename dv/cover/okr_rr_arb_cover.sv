// Cover points of every round-robin arbiter, bound into okr_rr_arb.
module okr_rr_arb_cover #(
    parameter int unsigned N = 8
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  `include "okr_assert.svh"

  // CONTENTION
  `OKR_COVER(contend_c, $countones(req_i) > 1)
  `OKR_COVER(all_request_c, req_i == '1)
  `OKR_COVER(contend_held_c, $countones(req_i) > 1 && !advance_i)

endmodule
