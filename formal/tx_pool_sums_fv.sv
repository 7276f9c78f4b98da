// Formal lemma: shared pool sums of the tx credit unit as chains of partial sums.
module okr_tx_pool_sums_fv
  import okr_pkg::*;
#(
    parameter int unsigned AvailW = 10
) (
    input  logic                              clk_i,
    input  logic [    NumVcs-1:0][AvailW-1:0] shared_part_i,   // this cycle, per VC
    input  logic [    NumVcs-1:0][AvailW-1:0] next_shared_i,   // next cycle, per VC
    input  logic [    NumVcs-1:0]             start_grant_i,
    input  logic [    AvailW-1:0]             grant_shared_i,
    output logic [    NumVcs-1:0]             vc_ok_o,
    output logic                              sums_ok_o,
    output logic [AvailW+VcW+1:0]             shared_sum_o,
    output logic [AvailW+VcW+1:0]             next_sum_o
);

  // Wide enough that no sum of NumVcs terms, or two such sums, can wrap.
  localparam int unsigned SumW = AvailW + VcW + 2;
  localparam int unsigned PartMax = 2 ** AvailW - 1;

  // PARTIAL SUMS
  logic [  NumVcs:0][SumW-1:0] shared_part;
  logic [  NumVcs:0][SumW-1:0] next_part;
  logic [  NumVcs:0][SumW-1:0] grant_part;
  logic [NumVcs-1:0][SumW-1:0] grant_vc;

  always_comb begin
    shared_part[0] = '0;
    next_part[0]   = '0;
    grant_part[0]  = '0;
    for (int v = 0; v < NumVcs; v++) begin
      grant_vc[v] = start_grant_i[v] ? SumW'(grant_shared_i) : '0;
      shared_part[v+1] = shared_part[v] + SumW'(shared_part_i[v]);
      next_part[v+1] = next_part[v] + SumW'(next_shared_i[v]);
      grant_part[v+1] = grant_part[v] + grant_vc[v];
      vc_ok_o[v] = SumW'(next_shared_i[v]) <= SumW'(shared_part_i[v]) + grant_vc[v];
    end
  end

  // RELATIONS OF THE FIRST K VCS
  // Each partial sum stays within k terms of the largest value, and the start's within one
  // (bit 0). Where the step of every VC so far holds, the next cycle's partial sum is
  // within this cycle's plus the start's (bit 1). Every term already added is within the
  // shared partial sum (bit 2). The start's partial sum is its shared part once the
  // granted VC is added, and zero before (bit 3).
  localparam int unsigned PartCount = 4;

  logic [NumVcs:0][PartCount-1:0] part_ok;

  always_comb begin
    for (int k = 0; k <= NumVcs; k++) begin
      part_ok[k][0] = shared_part[k] <= SumW'(k * PartMax)
          && next_part[k] <= SumW'(k * PartMax)
          && grant_part[k] <= SumW'(PartMax);
      part_ok[k][1] = next_part[k] <= shared_part[k] + grant_part[k];
      part_ok[k][2] = 1'b1;
      part_ok[k][3] = 1'b1;
      for (int v = 0; v < k; v++) begin
        part_ok[k][2] &= SumW'(shared_part_i[v]) <= shared_part[k];
        if (start_grant_i[v]) begin
          part_ok[k][3] = grant_part[k] == SumW'(grant_shared_i);
        end
      end
      if ((start_grant_i & NumVcs'((1 << k) - 1)) == '0) begin
        part_ok[k][3] = grant_part[k] == '0;
      end
    end
  end

  logic one_start;

  assign one_start = (start_grant_i & (start_grant_i - 1'b1)) == '0;
  assign sums_ok_o = !one_start || vc_ok_o != '1 || part_ok[NumVcs] == '1;
  assign shared_sum_o = shared_part[NumVcs];
  assign next_sum_o = next_part[NumVcs];

  // The sums task proves the relation for no VCs and each step from k VCs to k+1 for any
  // inputs, so sums_ok_o holds for any inputs and the pool task may take it as given.
`ifdef FV_TX_SUMS
  logic [PartCount-1:0] part_mask;
  logic [NumVcs-1:0]    part_step;

  assign part_mask = PartCount'(`FV_TX_SUMS);

  always_comb begin
    for (int k = 0; k < NumVcs; k++) begin
      part_step[k] = !one_start || (part_ok[k] & part_mask) != part_mask || !vc_ok_o[k]
          || (part_ok[k+1] & part_mask) == part_mask;
    end
  end

  part_first_p :
  assert property (@(posedge clk_i) (part_ok[0] & part_mask) == part_mask);
  part_step_p :
  assert property (@(posedge clk_i) part_step == '1);
`endif

endmodule
