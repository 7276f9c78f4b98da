// Cover points of the downstream credit state, bound into every okr_tx_credit.
module okr_tx_credit_cover
  import okr_pkg::*;
#(
    parameter int unsigned OutW = 9
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [NumVcs-1:0]           ret_hit,
    input logic                        excess,
    input logic [NumVcs-1:0][OutW-1:0] out_q
);

  `include "okr_assert.svh"

  logic idle_return;

  always_comb begin
    idle_return = 1'b0;
    for (int v = 0; v < NumVcs; v++) idle_return |= ret_hit[v] && (out_q[v] == '0);
  end

  // EXCESS CREDIT
  `OKR_COVER(excess_c, excess)
  `OKR_COVER(excess_nothing_outstanding_c, idle_return)

endmodule
