// Round-robin arbiter with a registered priority pointer.
module okr_rr_arb #(
    parameter int unsigned N = 8
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         advance_i,  // the grant was taken
    output logic [N-1:0] grant_o,
    output logic         valid_o
);

  `include "okr_assert.svh"

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // PRIORITY PICK
  assign masked_req = req_i & mask_q;

  always_comb begin
    masked_grant = '0;
    plain_grant  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) begin
        masked_grant = '0;
        masked_grant[i] = 1'b1;
      end
      if (req_i[i]) begin
        plain_grant = '0;
        plain_grant[i] = 1'b1;
      end
    end
  end

  assign grant_o = (|masked_req) ? masked_grant : plain_grant;
  assign valid_o = |req_i;

  // POINTER UPDATE
  // Requests above the winner get priority next time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      mask_q <= ~((grant_o << 1) - N'(1));
    end
  end

  // ASSERTIONS
  `OKR_ASSERT(grant_onehot_a, $onehot0(grant_o))
  `OKR_ASSERT(grant_in_req_a, (grant_o & ~req_i) == '0)
  `OKR_ASSERT(grant_when_req_a, (|req_i) |-> (|grant_o))
  `OKR_ASSERT_KNOWN(grant_known_a, grant_o)

`ifndef OKR_NO_ASSERT
  // A held request is passed over by at most N - 1 grants that advance the pointer.
  localparam int unsigned PassW = $clog2(N + 1);
  logic [N-1:0][PassW-1:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req_i[i] || grant_o[i]) begin
          passed_q[i] <= '0;
        end else if (advance_i && valid_o && passed_q[i] != '1) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_pass_checks
    `OKR_ASSERT(pass_bound_a, 32'(passed_q[i]) < N)
  end
`endif

endmodule
