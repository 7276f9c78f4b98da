// Upstream's view of the input buffer by input VC, reserve first and shared pool beyond it.
module okr_rx_acct
  import okr_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      session_i,       // rx session active this cycle
    input  logic                      start_i,         // and it starts in this cycle
    input  logic                      wr_valid_i,
    input  logic         [   VcW-1:0] wr_vc_i,
    input  vc_credit_t   [       1:0] free_i,
    input  logic         [       1:0] free_residue_i,
    input  link_credit_t              pay_i,           // owed credits paid this cycle
    output logic         [NumVcs-1:0] slot_avail_o,
    output logic                      empty_o
);

  `include "okr_assert.svh"

  localparam int unsigned UsedW = 8;
  localparam int unsigned SumW = UsedW + 3;
  localparam logic [UsedW-1:0] Reserve = UsedW'(VcReserve);
  localparam logic [UsedW-1:0] Shared = UsedW'(SharedSlots);
  localparam logic [UsedW-1:0] MaxUsed = UsedW'(VcReserve + SharedSlots);

  // Outside a session every count sits at what a new session owes, so nothing is
  // available in the start cycle and the counts need no separate load.
  function automatic logic [UsedW-1:0] owed_at_start(int unsigned vc);
    return (vc == 0) ? MaxUsed : Reserve;
  endfunction

  logic [NumVcs-1:0][UsedW-1:0] used_q;
  logic [NumVcs-1:0][UsedW-1:0] used_d;
  logic [UsedW-1:0] shared_q;
  logic [UsedW-1:0] shared_d;

  // SESSION FREES
  // Frees are applied a cycle late to keep the pool sum off the free path. The count only
  // stays high for longer, and the credit for the slot leaves later still.
  vc_credit_t [1:0] free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        free_q[k].valid <= session_i && !start_i && free_i[k].valid && !free_residue_i[k];
        free_q[k].vc    <= free_i[k].vc;
      end
    end
  end

  // PER-VC COUNTS
  logic [NumVcs-1:0][UsedW-1:0] base;
  logic [NumVcs-1:0] base_full;
  logic [SumW-1:0] base_shared;

  always_comb begin
    base_shared = '0;
    for (int v = 0; v < NumVcs; v++) begin
      logic [1:0] frees;
      logic [CreditCntW-1:0] paid;
      frees = 2'(free_q[0].valid && free_q[0].vc == VcW'(v)) +
              2'(free_q[1].valid && free_q[1].vc == VcW'(v));
      paid = (pay_i.valid && pay_i.vc == VcW'(v)) ? pay_i.count : '0;
      base[v] = used_q[v] - UsedW'(frees) - UsedW'(paid);
      base_full[v] = (base[v] >= Reserve);
      if (base[v] > Reserve) begin
        base_shared = base_shared + SumW'(base[v] - Reserve);
      end
    end
  end

  // SHARED POOL
  // The pool is recomputed from the counts before the write, and the write adds one to it
  // when its VC's reserve is already used.
  logic write_shared;

  assign write_shared = wr_valid_i && base_full[wr_vc_i];

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      if (!session_i) begin
        used_d[v] = owed_at_start(v);
      end else begin
        used_d[v] = base[v] + UsedW'(wr_valid_i && wr_vc_i == VcW'(v));
      end
    end
    shared_d = session_i ? UsedW'(base_shared) + UsedW'(write_shared) : Shared;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int v = 0; v < NumVcs; v++) begin
        used_q[v] <= owed_at_start(v);
      end
      shared_q <= Shared;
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
  `OKR_ASSERT(base_shared_bound_a, base_shared <= SumW'(Shared))
  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_checks
    `OKR_ASSERT(used_bound_a, used_q[v] <= MaxUsed)
    `OKR_ASSERT(no_write_without_slot_a, wr_valid_i && wr_vc_i == VcW'(v) |-> slot_avail_o[v])
    `OKR_ASSERT(no_underflow_a,
                used_q[v] >= UsedW'(free_q[0].valid && free_q[0].vc == VcW'(v)) +
                             UsedW'(free_q[1].valid && free_q[1].vc == VcW'(v)) +
                             ((pay_i.valid && pay_i.vc == VcW'(v)) ? UsedW'(pay_i.count) : '0))
    `OKR_ASSERT(full_outside_session_a, !session_i |=> used_q[v] == owed_at_start(v))
  end
`endif

endmodule
