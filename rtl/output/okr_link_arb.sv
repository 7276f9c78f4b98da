// Link arbiter of one output, one flit per cycle among the VCs with a flit ready.
module okr_link_arb #(
    parameter okr_pkg::build_e Build = okr_pkg::BuildDragonfly
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic [           okr_pkg::NumVcs-1:0]                       req_i,
    input  logic [           okr_pkg::NumVcs-1:0]                       mask_i,
    input  logic [okr_pkg::NumTrafficClasses-1:0][okr_pkg::WeightW-1:0] weight_i,
    output logic [           okr_pkg::NumVcs-1:0]                       grant_o,
    output logic                                                        valid_o
);

  import okr_pkg::*;

  `include "okr_assert.svh"

  // MASKED PICK
  // The pick is made on the unmasked request. A masked pick is not granted and leaves the
  // arbiter as it was. The next cycle follows no link read, so it has no mask and grants
  // from the same state. Picking from the masked request instead would let other rows move
  // the pointer past a masked VC in every masked cycle.
  logic [NumVcs-1:0] pick;
  logic              pick_valid;
  logic              blocked;

`ifndef OKR_NO_ASSERT
  localparam int unsigned LimitW = WeightW + $clog2(NumTrafficClasses) + 2;
  logic [NumVcs-1:0][LimitW-1:0] wait_limit;  // cycles
  logic                          weights_changed;
`endif

  assign blocked = |(pick & mask_i);
  assign grant_o = blocked ? '0 : pick;
  assign valid_o = pick_valid && !blocked;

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
        .advance_i(!blocked),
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
      pick = '0;
      if (keep || turn_valid) begin
        if (class_vc_req[served] == 2'b11) begin
          pick[{served, vc_ptr_q[served]}] = 1'b1;
        end else begin
          pick[{served, class_vc_req[served][1]}] = 1'b1;
        end
      end
    end

    assign pick_valid = keep || turn_valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        current_q <= '0;
        deficit_q <= '0;
        vc_ptr_q  <= '0;
      end else if (!blocked) begin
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
    // its sibling, so fewer than twice the sum of the quanta go to other VCs. With at most
    // one masked cycle before each grant, that is 4 * (Q - q + 1) cycles, where Q is the sum
    // of the quanta and q the quantum of the VC's own class. A change of the weights
    // restarts both counts.
    localparam int unsigned SumW = LimitW;
    logic [             SumW-1:0]              quantum_sum;
    logic [NumTrafficClasses-1:0][   SumW-1:0] class_quantum;
    logic [           NumVcs-1:0][   SumW-1:0] passed_q;
    logic [NumTrafficClasses-1:0][WeightW-1:0] weight_q;

    always_comb begin
      quantum_sum = '0;
      for (int t = 0; t < NumTrafficClasses; t++) begin
        class_quantum[t] = (weight_i[t] == '0) ? SumW'(1) : SumW'(weight_i[t]);
        quantum_sum += class_quantum[t];
      end
      for (int v = 0; v < NumVcs; v++) begin
        wait_limit[v] = SumW'(4) * (quantum_sum - class_quantum[v/VcsPerClass] + SumW'(1));
      end
    end

    assign weights_changed = weight_i != weight_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q <= '0;
        weight_q <= '0;
      end else begin
        weight_q <= weight_i;
        for (int v = 0; v < NumVcs; v++) begin
          if (grant_o[v] || (!req_i[v] && (|req_i)) || weights_changed) begin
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

    `OKR_ASSERT(held_state_a,
                blocked |=> $stable({current_q, deficit_q, vc_ptr_q, gen_drr.u_class_arb.mask_q}))
`endif
  end else begin : gen_rr
    okr_rr_arb #(
        .N(NumVcs)
    ) u_vc_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req_i),
        .advance_i(!blocked),
        .grant_o  (pick),
        .valid_o  (pick_valid)
    );

    logic unused_weight;
    assign unused_weight = ^weight_i;

`ifndef OKR_NO_ASSERT
    // Each of the NumVcs - 1 other VCs is granted at most once before this one, and at most
    // one masked cycle comes before each grant.
    assign wait_limit      = {NumVcs{LimitW'(2 * NumVcs)}};
    assign weights_changed = 1'b0;

    `OKR_ASSERT(held_state_a, blocked |=> $stable(gen_rr.u_vc_arb.mask_q))
`endif
  end

  // ASSERTIONS
  `OKR_ASSERT(grant_onehot_a, $onehot0(grant_o))
  `OKR_ASSERT(valid_grant_a, valid_o == (grant_o != '0))
  `OKR_ASSERT(grant_in_req_a, (grant_o & ~(req_i & ~mask_i)) == '0)
  `OKR_ASSERT(work_conserving_a, (|req_i) && !blocked |-> valid_o)
  `OKR_ASSERT(mask_after_grant_a, (mask_i != '0) |-> $past(valid_o))

`ifndef OKR_NO_ASSERT
  // WAIT BOUND
  // Cycles that a VC has asked without a grant, masked cycles included. A cycle in which
  // other VCs ask and this one does not restarts the count, and a cycle without any request
  // keeps it.
  logic [NumVcs-1:0][LimitW-1:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (grant_o[v] || (!req_i[v] && (|req_i)) || weights_changed) begin
          waited_q[v] <= '0;
        end else if (req_i[v] && (waited_q[v] != '1)) begin
          waited_q[v] <= waited_q[v] + 1'b1;
        end
      end
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : gen_wait_checks
    `OKR_ASSERT(wait_bound_a, req_i[v] |-> waited_q[v] < wait_limit[v])
  end
`endif

endmodule
