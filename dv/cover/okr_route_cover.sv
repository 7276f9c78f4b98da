// Cover points of the route unit, bound into every okr_route.
module okr_route_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid,
    input logic table_bank,
    input logic busy_o
);

  `include "okr_assert.svh"

  logic table_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_bank_q <= 1'b0;
    end else begin
      table_bank_q <= table_bank;
    end
  end

  // COMMIT AGAINST LOOKUP
  // A lookup in flight on the old bank when the commit lands.
  `OKR_COVER(commit_during_lookup_c, busy_o)
  `OKR_COVER(commit_with_request_c, req_valid && table_bank != table_bank_q)

endmodule
