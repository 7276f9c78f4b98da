// Input-buffer slot accounting of one port by input VC, reserve first and shared pool beyond it.
module okr_rx_acct
  import okr_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    wr_valid_i,
    input  logic       [   VcW-1:0] wr_vc_i,
    input  vc_credit_t [       1:0] free_i,
    output logic       [NumVcs-1:0] slot_avail_o,
    output logic                    empty_o
);

  `include "okr_assert.svh"

  localparam int unsigned UsedW = 8;
  localparam int unsigned DeltaW = 4;  // signed sum of eight per-VC steps of -2 to +1
  localparam int unsigned SumW = 6;
  localparam logic [UsedW-1:0] Reserve = UsedW'(VcReserve);
  localparam logic [UsedW-1:0] Shared = UsedW'(SharedSlots);
  localparam logic [UsedW-1:0] MaxUsed = UsedW'(VcReserve + SharedSlots);

  logic [NumVcs-1:0][UsedW-1:0] used_q;
  logic [NumVcs-1:0][UsedW-1:0] used_d;
  logic [UsedW-1:0] shared_q;
  logic [UsedW-1:0] shared_d;
  logic [NumVcs-1:0][DeltaW-1:0] shared_step;
  logic [SumW-1:0] shared_sum;

  // PER-VC COUNTS
  // The shared part of a VC is max(0, used - reserve), so the pool moves only when a
  // write or free crosses the reserve boundary of its VC.
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic inc;
      logic [1:0] dec;
      inc = wr_valid_i && (wr_vc_i == VcW'(v));
      dec = 2'(free_i[0].valid && (free_i[0].vc == VcW'(v))) +
            2'(free_i[1].valid && (free_i[1].vc == VcW'(v)));
      used_d[v] = used_q[v] + UsedW'(inc) - UsedW'(dec);

      shared_step[v] = '0;
      if (inc && dec == 2'd0) begin
        if (used_q[v] >= Reserve) begin
          shared_step[v] = DeltaW'(1);
        end
      end else if ((!inc && dec == 2'd1) || (inc && dec == 2'd2)) begin
        if (used_q[v] > Reserve) begin
          shared_step[v] = '1;
        end
      end else if (!inc && dec == 2'd2) begin
        if (used_q[v] > Reserve + UsedW'(1)) begin
          shared_step[v] = -DeltaW'(2);
        end else if (used_q[v] == Reserve + UsedW'(1)) begin
          shared_step[v] = '1;
        end
      end
    end
  end

  // SHARED POOL
  always_comb begin
    shared_sum = '0;
    for (int v = 0; v < NumVcs; v++) begin
      shared_sum = shared_sum + {{(SumW - DeltaW) {shared_step[v][DeltaW-1]}}, shared_step[v]};
    end
    shared_d = shared_q + {{(UsedW - SumW) {shared_sum[SumW-1]}}, shared_sum};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      shared_q <= '0;
    end else begin
      used_q   <= used_d;
      shared_q <= shared_d;
    end
  end

  // SLOT AVAILABILITY
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      slot_avail_o[v] = (used_q[v] < Reserve) || (shared_q < Shared);
    end
  end

  assign empty_o = (used_q == '0);

  // ASSERTIONS
`ifndef OKR_NO_ASSERT
  logic [UsedW+3:0] shared_check;
  always_comb begin
    shared_check = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (used_q[v] > Reserve) begin
        shared_check = shared_check + (UsedW + 4)'(used_q[v] - Reserve);
      end
    end
  end

  `OKR_ASSERT(shared_matches_vcs_a, shared_check == (UsedW + 4)'(shared_q))
  `OKR_ASSERT(shared_bound_a, shared_q <= Shared)
  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_checks
    `OKR_ASSERT(used_bound_a, used_q[v] <= MaxUsed)
    `OKR_ASSERT(no_write_without_slot_a, wr_valid_i && wr_vc_i == VcW'(v) |-> slot_avail_o[v])
    `OKR_ASSERT(no_free_underflow_a,
                used_q[v] >= UsedW'(free_i[0].valid && free_i[0].vc == VcW'(v)) +
                             UsedW'(free_i[1].valid && free_i[1].vc == VcW'(v)))
  end
`endif

endmodule
