// Formal harness: grant bound of the round-robin arbiter as the output start arbiter uses it.
module okr_rr_arb_fv #(
    parameter int unsigned N = 8
) (
    input logic         clk_i,
    input logic [N-1:0] req_i
);

  localparam int unsigned WaitW = $clog2(N + 1);

  // RESET
  // The initial value is formal-only. It holds reset in the first cycle and never again.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // DESIGN
  // The output port takes every start grant, so the pointer advances on every grant.
  logic [N-1:0] grant;
  logic         valid;

  okr_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(1'b1),
      .grant_o  (grant),
      .valid_o  (valid)
  );

  // GRANT BOUND
  // Cycles that a request has been held without a grant. It is granted in the Nth cycle
  // at the latest.
  logic [N-1:0][WaitW-1:0] waited_q;
  logic [N-1:0]            in_bound;
  logic                    one_grant;
  logic                    mask_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req_i[i] || grant[i]) begin
          waited_q[i] <= '0;
        end else if (waited_q[i] != '1) begin
          waited_q[i] <= waited_q[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      in_bound[i] = 32'(waited_q[i]) < N;
    end
    one_grant = (grant & (grant - 1'b1)) == '0 && (grant & ~req_i) == '0
        && (grant != '0) == (req_i != '0);
    mask_ok = 1'b0;
    for (int k = 0; k <= N; k++) begin
      if (u_dut.mask_q == ~N'((1 << k) - 1)) begin
        mask_ok = 1'b1;
      end
    end
  end

  grant_p: assert property (@(posedge clk_i) one_grant);
  start_bound_p: assert property (@(posedge clk_i) !rst_ni || in_bound == '1);
  mask_h: assert property (@(posedge clk_i) !rst_ni || mask_ok);

endmodule
