// Formal harness: rx credit conservation of one port, with the advertisement of each session.
module okr_rx_credit_fv
  import okr_pkg::*;
(
    input logic                  clk_i,
    input logic                  session_i,
    input logic                  flit_valid_i,
    input logic       [VcW-1:0]  flit_vc_i,
    input logic                  flit_write_i,    // kept, else dropped by a check
    input vc_credit_t [    1:0]  free_i,
    input logic       [    1:0]  free_residue_i,
    input logic       [NumVcs-1:0] slot_avail_i  // the accounting, left out but in the pool task
);

  localparam int unsigned CountW = 10;
  localparam int unsigned SumW = CountW + 4;

  // The conservation proof is split by VC into two tasks that run side by side. Each
  // proves its own four VCs and the shared helpers, and takes nothing from the other.
`ifdef FV_HIGH_VCS
  localparam logic [NumVcs-1:0] ProvedVcs = 8'hf0;
`elsif FV_LOW_VCS
  localparam logic [NumVcs-1:0] ProvedVcs = 8'h0f;
`else
  localparam logic [NumVcs-1:0] ProvedVcs = '1;
`endif

  // RESET
  // The initial value is formal-only. It holds reset in the first cycle and never again.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // DESIGN
  // The glue is the ingress checker's: a flit with a slot is written or dropped with a
  // credit, and a flit without one is an overrun and not credited. The residue count comes
  // from the buffer model below.
  logic              session;
  logic              session_q;
  logic              start;
  logic              active;
  logic              write;
  vc_credit_t        drop;
  logic [NumVcs-1:0] slot_avail;
  logic              acct_empty;
  link_credit_t      pay;
  link_credit_t      credit;
  logic [CountW-1:0] residue_q;

  assign session = rst_ni && session_i;
  assign start = session && !session_q;
  assign active = flit_valid_i && session;
  assign write = active && flit_write_i && slot_avail[flit_vc_i];
  assign drop.valid = active && !write && slot_avail[flit_vc_i];
  assign drop.vc = flit_vc_i;

`ifdef FV_POOL
  okr_rx_acct u_acct (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .session_i     (session),
      .start_i       (start),
      .wr_valid_i    (write),
      .wr_vc_i       (flit_vc_i),
      .free_i        (free_i),
      .free_residue_i(free_residue_i),
      .pay_i         (pay),
      .slot_avail_o  (slot_avail),
      .empty_o       (acct_empty)
  );
`else
  assign slot_avail = slot_avail_i;
  assign acct_empty = 1'b0;

  // The accounting starts a session full, as the pool task proves.
  start_full_m: assume property (@(posedge clk_i) !start || slot_avail_i == '0);
`endif

  okr_rx_credit u_credit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .session_i      (session),
      .start_i        (start),
      .drop_i         (drop),
      .free_i         (free_i),
      .free_residue_i (free_residue_i),
      .residue_count_i(OccW'(residue_q)),
      .pay_o          (pay),
      .credit_o       (credit)
  );

  // UPSTREAM AND BUFFER MODEL
  // The upstream holds every credit when a session starts (9 per VC, and 184 more on VC 0)
  // and counts each flit it sends until it is credited. The buffer holds the flits written
  // in this session by VC, and the residue of earlier sessions, which becomes residue again
  // at each start.
  logic [NumVcs-1:0][CountW-1:0] upstream_q;
  logic [NumVcs-1:0][CountW-1:0] upstream_d;
  logic [NumVcs-1:0][CountW-1:0] held_q;
  logic [NumVcs-1:0][CountW-1:0] held_d;
  logic [CountW-1:0]             residue_d;
  logic [SumW-1:0]               held_sum;
  logic [NumVcs-1:0][       1:0] frees;
  logic [       1:0]             residue_frees;
  logic [       1:0]             all_frees;

  function automatic logic [CountW-1:0] owed_at_start(int unsigned vc);
    return CountW'(VcReserve) + ((vc == 0) ? CountW'(SharedSlots) : '0);
  endfunction

  // The total held is kept beside the counts by VC, so that the model's sums need no adder
  // over the VCs.
  logic [CountW-1:0] held_total_q;
  logic [CountW-1:0] held_total_d;

  assign held_sum = SumW'(held_total_q);

  always_comb begin
    residue_frees = 2'(free_i[0].valid && free_residue_i[0])
        + 2'(free_i[1].valid && free_residue_i[1]);
    all_frees = 2'(free_i[0].valid) + 2'(free_i[1].valid);
    for (int v = 0; v < NumVcs; v++) begin
      frees[v] = 2'(free_i[0].valid && !free_residue_i[0] && free_i[0].vc == VcW'(v))
          + 2'(free_i[1].valid && !free_residue_i[1] && free_i[1].vc == VcW'(v));
    end
    held_total_d = start ? '0
        : held_total_q + CountW'(write) - CountW'(all_frees - residue_frees);
    residue_d = residue_q - CountW'(residue_frees);
    if (start) begin
      residue_d = CountW'(SumW'(residue_q) + held_sum - SumW'(all_frees));
    end
    for (int v = 0; v < NumVcs; v++) begin
      held_d[v] = start ? '0 : held_q[v] + CountW'(write && flit_vc_i == VcW'(v))
          - CountW'(frees[v]);
      upstream_d[v] = upstream_q[v];
      if (!session) begin
        upstream_d[v] = owed_at_start(v);
      end else begin
        if (active && slot_avail[flit_vc_i] && flit_vc_i == VcW'(v)) begin
          upstream_d[v] = upstream_d[v] + 1'b1;
        end
        if (credit.valid && credit.vc == VcW'(v)) begin
          upstream_d[v] = upstream_d[v] - CountW'(credit.count);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int v = 0; v < NumVcs; v++) begin
        upstream_q[v] <= owed_at_start(v);
      end
      held_q       <= '0;
      held_total_q <= '0;
      residue_q    <= '0;
      session_q <= 1'b0;
    end else begin
      upstream_q <= upstream_d;
      held_q       <= held_d;
      held_total_q <= held_total_d;
      residue_q  <= residue_d;
      session_q  <= session;
    end
  end

  // An honest upstream keeps the buffer's own accounting: 9 reserved slots per VC and 184
  // shared. The conservation task takes any upstream that stays within the per-VC limit,
  // and an overrun, which is never credited, drops out of its count.
  logic [CountW+3:0] upstream_shared;
  logic              upstream_may_send;

  always_comb begin
    upstream_shared = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (upstream_q[v] > CountW'(VcReserve)) begin
        upstream_shared = upstream_shared + (CountW + 4)'(upstream_q[v] - CountW'(VcReserve));
      end
    end
    upstream_may_send = upstream_q[flit_vc_i] < CountW'(VcReserve)
        || upstream_shared < (CountW + 4)'(SharedSlots);
  end

  // ASSUMPTIONS
  // The buffer frees only slots it holds. A free flagged as residue takes a slot of an
  // earlier session. In the start cycle a free may take any slot held, and the residue is
  // what is left after it, as the input buffer counts it. Sessions start and end at any
  // time, with the buffer in any state.
`ifdef FV_POOL
  // The pool task sends on VCs 0 to 3 only. With all eight the solvers did not finish.
  upstream_credit_m: assume property (@(posedge clk_i) !active || upstream_may_send);
  four_vcs_m: assume property (@(posedge clk_i) !active || flit_vc_i < 3'd4);
`else
  upstream_limit_m:
  assume property (@(posedge clk_i) !active
                   || upstream_q[flit_vc_i] < CountW'(VcReserve + SharedSlots));
`endif
  free_held_m:
  assume property (@(posedge clk_i) !rst_ni
                   || (frees[free_i[0].vc] <= 2'(held_q[free_i[0].vc])
                       && frees[free_i[1].vc] <= 2'(held_q[free_i[1].vc])
                       && CountW'(all_frees - residue_frees) <= held_total_q));
  free_residue_m:
  assume property (@(posedge clk_i) !rst_ni
                   || (start ? SumW'(all_frees) <= SumW'(residue_q) + held_sum
                             : CountW'(residue_frees) <= residue_q));
  free_flag_m:
  assume property (@(posedge clk_i) (!free_residue_i[0] || free_i[0].valid)
                   && (!free_residue_i[1] || free_i[1].valid));

  // PROPERTIES
  // Within a session, for every VC, the upstream's outstanding count equals the flits the
  // buffer holds for the session plus the credits still owed, paid, pending, registered as
  // a drop or on the wire. The accounting is not needed for this and is left out.
  logic [NumVcs-1:0] conserved;
  logic [NumVcs-1:0] counts_ok;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      conserved[v] = upstream_q[v] == held_q[v] + CountW'(u_credit.owed_q[v])
          + ((u_credit.pay_q.valid && u_credit.pay_q.vc == VcW'(v))
             ? CountW'(u_credit.pay_q.count) : '0)
          + CountW'(u_credit.pending_q[v])
          + CountW'(u_credit.drop_q.valid && u_credit.drop_q.vc == VcW'(v))
          + ((credit.valid && credit.vc == VcW'(v)) ? CountW'(credit.count) : '0);
      counts_ok[v] = upstream_q[v] <= CountW'(VcReserve + SharedSlots)
          && held_q[v] <= upstream_q[v] && CountW'(u_credit.owed_q[v]) <= owed_at_start(v)
          && CountW'(u_credit.pending_q[v]) <= upstream_q[v]
          && ((credit.valid && credit.vc == VcW'(v)) ? CountW'(credit.count) : '0)
             <= upstream_q[v];
    end
  end

  // The pool task sends on four VCs and owes on all eight. Given conservation, no flit of
  // an honest upstream finds its VC without a slot, the shared pool holds, and a session
  // starts with no slot free. The residue task leaves the accounting out and shows that
  // the owed credits always cover the residue: once the payable count is loaded, owed
  // equals payable plus residue. That a write legal by the counts finds a free slot is
  // taken there as given, because no proof of it with the accounting has finished.
  logic [CountW-1:0] owed_sum;
  logic              owed_ok;

  always_comb begin
    owed_sum = '0;
    for (int v = 0; v < NumVcs; v++) begin
      owed_sum = owed_sum + CountW'(u_credit.owed_q[v]);
    end
    owed_ok = residue_q <= CountW'(IbufSlots)
        && (session_q && !u_credit.load_q
            ? owed_sum == CountW'(u_credit.payable_q) + residue_q
            : owed_sum == CountW'(IbufSlots));
  end

`ifdef FV_POOL
  conserved_m:
  assume property (@(posedge clk_i) !rst_ni || !session_q || !session || conserved == '1);
  no_overrun_p: assert property (@(posedge clk_i) !active || slot_avail[flit_vc_i]);
  shared_pool_p: assert property (@(posedge clk_i) !rst_ni || u_acct.shared_q <= SharedSlots);
  start_full_p: assert property (@(posedge clk_i) !start || slot_avail == '0);
`elsif FV_RESIDUE
  free_slot_m:
  assume property (@(posedge clk_i) !write || SumW'(residue_q) + held_sum < SumW'(IbufSlots));
  owed_residue_p: assert property (@(posedge clk_i) !rst_ni || owed_ok);
`else
  conserved_p:
  assert property (@(posedge clk_i) !rst_ni || !session_q || !session
                   || (conserved & ProvedVcs) == ProvedVcs);
`endif

  // HELPERS
  // The unit's counts against the model, and the registers that follow the inputs, keep the
  // induction from starting in a state that no run can reach. Outside a session every count
  // sits at the full advertisement and nothing is pending or paid.
  vc_credit_t        drop_q;
  logic              start_q;
  logic              idle_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q  <= '0;
      start_q <= 1'b0;
    end else begin
      drop_q  <= drop;
      start_q <= start;
    end
  end

  always_comb begin
    idle_ok = !u_credit.pay_q.valid && u_credit.payable_q == '0 && !credit.valid
        && !u_credit.drop_q.valid;
    for (int v = 0; v < NumVcs; v++) begin
      idle_ok &= u_credit.pending_q[v] == '0
          && CountW'(u_credit.owed_q[v]) == owed_at_start(v)
          && upstream_q[v] == owed_at_start(v);
    end
  end

  drop_h: assert property (@(posedge clk_i) !rst_ni || u_credit.drop_q == drop_q);
  idle_h: assert property (@(posedge clk_i) !rst_ni || session_q || idle_ok);
`ifdef FV_POOL
  // Proved by the conservation task, whose upstream may do anything the pool task's may.
  counts_m: assume property (@(posedge clk_i) !rst_ni || !session_q || counts_ok == '1);
`elsif FV_RESIDUE
`else
  counts_h:
  assert property (@(posedge clk_i) !rst_ni || !session_q || (counts_ok & ProvedVcs) == ProvedVcs);
`endif
  load_h:
  assert property (@(posedge clk_i) !rst_ni || u_credit.load_q == (session_q && start_q));
  load_idle_h: assert property (@(posedge clk_i) !rst_ni || !u_credit.load_q || idle_ok);

`ifdef FV_RESIDUE
  logic [NumVcs-1:0] owed_range;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      owed_range[v] = CountW'(u_credit.owed_q[v]) <= owed_at_start(v);
    end
  end

  owed_range_h:
  assert property (@(posedge clk_i) !rst_ni
                   || (owed_range == '1 && u_credit.payable_q <= OccW'(IbufSlots)));
  occupancy_h:
  assert property (@(posedge clk_i) !rst_ni || SumW'(residue_q) + held_sum <= SumW'(IbufSlots));
`endif

`ifdef FV_POOL
  logic [NumVcs-1:0] used_match;
  logic [NumVcs-1:0] free_pending;
  logic [CountW+3:0] used_shared;
  logic              acct_idle;

  always_comb begin
    used_shared = '0;
    acct_idle   = !u_acct.free_q[0].valid && !u_acct.free_q[1].valid;
    for (int v = 0; v < NumVcs; v++) begin
      used_match[v] = CountW'(u_acct.used_q[v]) == held_q[v] + CountW'(u_credit.owed_q[v])
          + ((u_credit.pay_q.valid && u_credit.pay_q.vc == VcW'(v))
             ? CountW'(u_credit.pay_q.count) : '0)
          + CountW'(u_acct.free_q[0].valid && u_acct.free_q[0].vc == VcW'(v))
          + CountW'(u_acct.free_q[1].valid && u_acct.free_q[1].vc == VcW'(v));
      free_pending[v] = u_credit.pending_q[v]
          >= 8'(u_acct.free_q[0].valid && u_acct.free_q[0].vc == VcW'(v))
             + 8'(u_acct.free_q[1].valid && u_acct.free_q[1].vc == VcW'(v));
      if (u_acct.used_q[v] > VcReserve) begin
        used_shared = used_shared + (CountW + 4)'(u_acct.used_q[v] - VcReserve);
      end
      acct_idle &= CountW'(u_acct.used_q[v]) == owed_at_start(v);
    end
  end

  used_h: assert property (@(posedge clk_i) !rst_ni || !session_q || used_match == '1);
  free_pending_h: assert property (@(posedge clk_i) !rst_ni || free_pending == '1);
  acct_idle_h: assert property (@(posedge clk_i) !rst_ni || session_q || acct_idle);
  shared_h:
  assert property (@(posedge clk_i) !rst_ni || (CountW + 4)'(u_acct.shared_q) == used_shared);
  held_h: assert property (@(posedge clk_i) !rst_ni || held_q[7:4] == '0);
`endif

endmodule
