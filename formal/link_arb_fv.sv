// Formal harness: wait bound of the link arbiter under the discard turn of the output port.
module okr_link_arb_fv
  import okr_pkg::*;
#(
    parameter build_e Build = BuildDragonfly
) (
    input logic                                      clk_i,
    input logic [           NumVcs-1:0]              req_i,
    input logic [           NumVcs-1:0]              mask_i,
    input logic [NumTrafficClasses-1:0][WeightW-1:0] weight_i
);

  localparam int unsigned SmallW = 2;  // weights of the proof, 0 to 3
  localparam int unsigned WaitW = 8;

  // RESET
  // The initial value is formal-only. It holds reset in the first cycle and never again.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // DESIGN
  logic [NumVcs-1:0] grant;
  logic              valid;

  okr_link_arb #(
      .Build(Build)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req_i),
      .mask_i  (mask_i),
      .weight_i(weight_i),
      .grant_o (grant),
      .valid_o (valid)
  );

  // ENVIRONMENT
  // The output port masks VCs only in the cycle after a link read. The weights are small and
  // do not change.
  logic                                      valid_q;
  logic [NumTrafficClasses-1:0][WeightW-1:0] weight_q;
  logic                                      weights_ok;

  always_ff @(posedge clk_i) begin
    valid_q  <= rst_ni && valid;
    weight_q <= weight_i;
  end

  always_comb begin
    weights_ok = !rst_ni || (weight_i == weight_q);
    for (int t = 0; t < NumTrafficClasses; t++) begin
      weights_ok &= weight_i[t] < WeightW'(1 << SmallW);
    end
  end

  mask_m: assume property (@(posedge clk_i) mask_i == '0 || valid_q);
  weight_m: assume property (@(posedge clk_i) weights_ok);

  // WAIT BOUND
  // Cycles that a VC has asked without a grant, counted as okr_link_arb wait_bound_a counts
  // them, against 2 * NumVcs in the dragonfly build and 4 * (Q - q + 1) in the Clos build.
  logic [           NumVcs-1:0][WaitW-1:0] waited_q;
  logic [           NumVcs-1:0][WaitW-1:0] limit;
  logic [            WaitW-1:0]            quantum_sum;
  logic [NumTrafficClasses-1:0][WaitW-1:0] class_quantum;
  logic [           NumVcs-1:0]            in_bound;
  logic                                    grant_ok;
  logic                                    work_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (grant[v] || (!req_i[v] && (|req_i))) begin
          waited_q[v] <= '0;
        end else if (req_i[v] && (waited_q[v] != '1)) begin
          waited_q[v] <= waited_q[v] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    quantum_sum = '0;
    for (int t = 0; t < NumTrafficClasses; t++) begin
      class_quantum[t] = (weight_i[t] == '0) ? WaitW'(1) : WaitW'(weight_i[t]);
      quantum_sum += class_quantum[t];
    end
    for (int v = 0; v < NumVcs; v++) begin
      if (Build == BuildClos) begin
        limit[v] = WaitW'(4) * (quantum_sum - class_quantum[v/2] + WaitW'(1));
      end else begin
        limit[v] = WaitW'(2 * NumVcs);
      end
      in_bound[v] = !req_i[v] || (waited_q[v] < limit[v]);
    end
    grant_ok = ((grant & (grant - 1'b1)) == '0) && ((grant & ~(req_i & ~mask_i)) == '0)
        && (valid == (grant != '0));
    work_ok = (req_i == '0) || u_dut.blocked || valid;
  end

  grant_p: assert property (@(posedge clk_i) !rst_ni || grant_ok);
  work_p: assert property (@(posedge clk_i) !rst_ni || work_ok);
  bound_p: assert property (@(posedge clk_i) !rst_ni || in_bound == '1);

endmodule
