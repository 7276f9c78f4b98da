// Link arbiter of one output, one flit per cycle among the VCs with a flit ready.
module okr_link_arb #(
    parameter okr_pkg::build_e Build = okr_pkg::BuildDragonfly
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic [           okr_pkg::NumVcs-1:0]                       req_i,
    input  logic [okr_pkg::NumTrafficClasses-1:0][okr_pkg::WeightW-1:0] weight_i,
    output logic [           okr_pkg::NumVcs-1:0]                       grant_o,
    output logic                                                        valid_o
);

  import okr_pkg::*;

  `include "okr_assert.svh"

  if (Build == BuildClos) begin : gen_drr
    // DEFICIT ROUND ROBIN
    // Every flit costs one, so a class sends up to its weight in flits per turn and
    // forfeits the rest of its quantum when it runs dry. A weight of zero counts as one
    // so that no class is shut out.
    localparam int unsigned VcsPerClass = NumVcs / NumTrafficClasses;
    localparam int unsigned ClassW = $clog2(NumTrafficClasses);

    logic [NumTrafficClasses-1:0]                  class_req;
    logic [NumTrafficClasses-1:0][VcsPerClass-1:0] class_vc_req;
    logic [           ClassW-1:0]                  current_q;
    logic [          WeightW-1:0]                  deficit_q;
    logic                                          keep;
    logic [NumTrafficClasses-1:0]                  turn;
    logic                                          turn_valid;
    logic [           ClassW-1:0]                  turn_class;
    logic [           ClassW-1:0]                  served;
    logic [          WeightW-1:0]                  quantum;
    logic [NumTrafficClasses-1:0]                  vc_ptr_q;

    always_comb begin
      for (int t = 0; t < NumTrafficClasses; t++) begin
        class_vc_req[t] = req_i[t*VcsPerClass+:VcsPerClass];
        class_req[t]    = |class_vc_req[t];
      end
    end

    assign keep = class_req[current_q] && (deficit_q != '0);

    okr_rr_arb #(
        .N(NumTrafficClasses)
    ) u_class_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (class_req & {NumTrafficClasses{!keep}}),
        .advance_i(1'b1),
        .grant_o  (turn),
        .valid_o  (turn_valid)
    );

    always_comb begin
      turn_class = '0;
      for (int t = 0; t < NumTrafficClasses; t++) begin
        if (turn[t]) begin
          turn_class = ClassW'(t);
        end
      end
      served  = keep ? current_q : turn_class;
      quantum = (weight_i[turn_class] == '0) ? WeightW'(1) : weight_i[turn_class];
    end

    // Two VCs per class (the message classes) alternate.
    always_comb begin
      grant_o = '0;
      if (keep || turn_valid) begin
        if (class_vc_req[served] == 2'b11) begin
          grant_o[{served, vc_ptr_q[served]}] = 1'b1;
        end else begin
          grant_o[{served, class_vc_req[served][1]}] = 1'b1;
        end
      end
    end

    assign valid_o = keep || turn_valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        current_q <= '0;
        deficit_q <= '0;
        vc_ptr_q  <= '0;
      end else begin
        if (keep) begin
          deficit_q <= deficit_q - 1'b1;
        end else if (turn_valid) begin
          current_q <= turn_class;
          deficit_q <= quantum - 1'b1;
        end else begin
          deficit_q <= '0;
        end
        if (valid_o && (class_vc_req[served] == 2'b11)) begin
          vc_ptr_q[served] <= !vc_ptr_q[served];
        end
      end
    end

    `OKR_ASSERT(two_vcs_per_class_a, VcsPerClass == 2)

`ifndef OKR_NO_ASSERT
    // GRANT BOUND
    // A VC that keeps asking sees at most two turns of every other class and one grant of
    // its sibling, so fewer than twice the sum of the quanta go to other VCs. Cycles
    // without any request keep the count, and a change of the weights restarts it.
    localparam int unsigned SumW = WeightW + ClassW + 2;
    logic [             SumW-1:0]              quantum_sum;
    logic [           NumVcs-1:0][   SumW-1:0] passed_q;
    logic [NumTrafficClasses-1:0][WeightW-1:0] weight_q;

    always_comb begin
      quantum_sum = '0;
      for (int t = 0; t < NumTrafficClasses; t++) begin
        quantum_sum += (weight_i[t] == '0) ? SumW'(1) : SumW'(weight_i[t]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q <= '0;
        weight_q <= '0;
      end else begin
        weight_q <= weight_i;
        for (int v = 0; v < NumVcs; v++) begin
          if (grant_o[v] || (!req_i[v] && (|req_i)) || (weight_i != weight_q)) begin
            passed_q[v] <= '0;
          end else if (valid_o && (passed_q[v] != '1)) begin
            passed_q[v] <= passed_q[v] + 1'b1;
          end
        end
      end
    end

    for (genvar v = 0; v < NumVcs; v++) begin : gen_bound_checks
      `OKR_ASSERT(grant_bound_a, req_i[v] |-> passed_q[v] < 2 * quantum_sum)
    end
`endif
  end else begin : gen_rr
    okr_rr_arb #(
        .N(NumVcs)
    ) u_vc_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req_i),
        .advance_i(1'b1),
        .grant_o  (grant_o),
        .valid_o  (valid_o)
    );

    logic unused_weight;
    assign unused_weight = ^weight_i;
  end

  `OKR_ASSERT(grant_onehot_a, $onehot0(grant_o))
  `OKR_ASSERT(grant_in_req_a, (grant_o & ~req_i) == '0)
  `OKR_ASSERT(work_conserving_a, (|req_i) |-> valid_o)

endmodule
