// Subswitch arbiter: urgent requests first, then oldest, then lock holders, then round robin.
module okr_sw_arb #(
    parameter int unsigned N = 8,
    parameter int unsigned KeyW = 9
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [N-1:0]           req_i,
    input  logic [N-1:0]           urgent_i,   // waited past the urgency threshold
    input  logic [N-1:0][KeyW-1:0] key_i,      // saturated age, larger is older
    input  logic [N-1:0]           hold_i,     // holds a column lock
    input  logic                   advance_i,  // the grant was taken
    output logic [N-1:0]           grant_o,
    output logic                   valid_o
);

  `include "okr_assert.svh"

  logic [N-1:0] urgent_req;
  logic [N-1:0] oldest;
  logic [N-1:0] oldest_hold;
  logic [N-1:0] candidates;

  // PRIORITY TIERS
  // Every pair is compared in parallel, so the depth is one comparator and an AND tree.
  assign urgent_req = req_i & urgent_i;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      oldest[i] = req_i[i];
      for (int j = 0; j < N; j++) begin
        if (req_i[j] && (key_i[j] > key_i[i])) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  assign oldest_hold = oldest & hold_i;

  always_comb begin
    if (|urgent_req) begin
      candidates = urgent_req;
    end else if (|oldest_hold) begin
      candidates = oldest_hold;
    end else begin
      candidates = oldest;
    end
  end

  // ROUND ROBIN
  okr_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (candidates),
      .advance_i(advance_i),
      .grant_o  (grant_o),
      .valid_o  (valid_o)
  );

  `OKR_ASSERT(grant_in_req_a, (grant_o & ~req_i) == '0)
  `OKR_ASSERT(grant_when_req_a, (|req_i) == valid_o)
  `OKR_ASSERT(urgent_first_a, (|urgent_req) |-> ((grant_o & urgent_req) != '0))

endmodule
