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
    input logic       [NumVcs-1:0] slot_avail_i  // unused where the accounting is in
);

  localparam int unsigned CountW = 10;
  localparam int unsigned SumW = CountW + 4;

`ifdef FV_POOL
`define FV_ACCT
`endif
`ifdef FV_FREE_SLOT
`define FV_ACCT
`endif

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

`ifdef FV_ACCT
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
`elsif FV_FREE_SLOT
`else
  upstream_limit_m:
  assume property (@(posedge clk_i) !active
                   || upstream_q[flit_vc_i] < CountW'(VcReserve + SharedSlots));
`endif
  free_held_m:
  assume property (@(posedge clk_i) !rst_ni
                   || (CountW'(frees[free_i[0].vc]) <= held_q[free_i[0].vc]
                       && CountW'(frees[free_i[1].vc]) <= held_q[free_i[1].vc]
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
  // equals payable plus residue. It takes as given that a write legal by the counts finds
  // a free slot, which the free-slot task proves from the owed-residue property of earlier
  // cycles only, so the two proofs do not rest on each other in the same cycle.
  logic [NumVcs:0][CountW+1:0] owed_part;
  logic [CountW-1:0]           owed_sum;
  logic                        owed_ok;

  always_comb begin
    owed_part[0] = '0;
    for (int v = 0; v < NumVcs; v++) begin
      owed_part[v+1] = owed_part[v] + (CountW + 2)'(u_credit.owed_q[v]);
    end
    owed_sum = CountW'(owed_part[NumVcs]);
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
`elsif FV_FREE_SLOT
`ifdef FV_SLOT_COUNTS
  start_full_p: assert property (@(posedge clk_i) !start || slot_avail == '0);
`elsif FV_SLOT_SUMS
`else
  // The owed-residue property is taken one cycle late. sby checks a clocked assertion one
  // cycle after the values it samples, and the register keeps the assumption from reaching
  // that later cycle, whose owed count may rest on the write being checked.
  logic owed_ok_q = 1'b1;  // formal-only initial value

  always_ff @(posedge clk_i) owed_ok_q <= !rst_ni || owed_ok;

  owed_residue_m: assume property (@(posedge clk_i) owed_ok_q);
`ifdef FV_SLOT_COVER
  residue_write_c: cover property (@(posedge clk_i) write && residue_q != '0);
`else
  free_slot_p:
  assert property (@(posedge clk_i) !write || SumW'(residue_q) + held_sum < SumW'(IbufSlots));
`endif
`endif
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

  load_h:
  assert property (@(posedge clk_i) !rst_ni || u_credit.load_q == (session_q && start_q));
`ifndef FV_FREE_SLOT
  drop_h: assert property (@(posedge clk_i) !rst_ni || u_credit.drop_q == drop_q);
  idle_h: assert property (@(posedge clk_i) !rst_ni || session_q || idle_ok);
  load_idle_h: assert property (@(posedge clk_i) !rst_ni || !u_credit.load_q || idle_ok);
`endif
`ifdef FV_POOL
  // Proved by the conservation task, whose upstream may do anything the pool task's may.
  counts_m: assume property (@(posedge clk_i) !rst_ni || !session_q || counts_ok == '1);
`elsif FV_RESIDUE
`elsif FV_FREE_SLOT
`else
  counts_h:
  assert property (@(posedge clk_i) !rst_ni || !session_q || (counts_ok & ProvedVcs) == ProvedVcs);
`endif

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

`ifdef FV_FREE_SLOT
  // SUMS OVER THE VCS
  // Every sum is built as a chain of partial sums. The sums tasks prove that the relations
  // between the chains hold for no VCs and carry over from the first k VCs to the first
  // k+1, for each k, so they hold for the whole sums, which the other tasks take as given.
  // The same relations stated on the whole sums did not finish, because the solver had to
  // reorder long chains of adds.
  localparam int unsigned WideW = CountW + 2;
  localparam int unsigned AcctW = 8;
  localparam int unsigned BaseSumW = AcctW + 3;
  localparam logic [AcctW-1:0] AcctReserve = AcctW'(VcReserve);
  localparam int unsigned PartCount = 7;

  logic [NumVcs:0][   WideW-1:0] used_part;
  logic [NumVcs:0][   WideW-1:0] reserve_part;
  logic [NumVcs:0][   WideW-1:0] shared_part;
  logic [NumVcs:0][   WideW-1:0] held_part;
  logic [NumVcs:0][   WideW-1:0] flight_part;       // paid or freed, not yet counted down
  logic [NumVcs:0][   WideW-1:0] acct_part;         // what the accounting should count
  logic [NumVcs-1:0][WideW-1:0]  acct_expect;
  logic [NumVcs:0][   WideW-1:0] next_shared_part;  // shared parts after this cycle
  logic [NumVcs:0][BaseSumW-1:0] base_shared_part;  // as the accounting adds them
  logic [NumVcs:0][   WideW-1:0] next_held_part;
  logic [NumVcs:0][   WideW-1:0] owed_max_part;

  always_comb begin
    used_part[0]        = '0;
    reserve_part[0]     = '0;
    shared_part[0]      = '0;
    held_part[0]        = '0;
    flight_part[0]      = '0;
    acct_part[0]        = '0;
    next_shared_part[0] = '0;
    base_shared_part[0] = '0;
    next_held_part[0]   = '0;
    owed_max_part[0]    = '0;
    for (int v = 0; v < NumVcs; v++) begin
      acct_expect[v] = WideW'(held_q[v]) + WideW'(u_credit.owed_q[v])
          + ((u_credit.pay_q.valid && u_credit.pay_q.vc == VcW'(v))
             ? WideW'(u_credit.pay_q.count) : '0)
          + WideW'(u_acct.free_q[0].valid && u_acct.free_q[0].vc == VcW'(v))
          + WideW'(u_acct.free_q[1].valid && u_acct.free_q[1].vc == VcW'(v));
    end
    for (int v = 0; v < NumVcs; v++) begin
      logic [AcctW-1:0] used;
      logic [AcctW-1:0] base;
      logic [AcctW-1:0] next;
      used = u_acct.used_q[v];
      base = u_acct.base[v];
      next = base + AcctW'(write && flit_vc_i == VcW'(v));
      used_part[v+1] = used_part[v] + WideW'(used);
      reserve_part[v+1] = reserve_part[v] + ((used > AcctReserve) ? WideW'(VcReserve) : WideW'(used));
      shared_part[v+1] = shared_part[v] + ((used > AcctReserve) ? WideW'(used - AcctReserve) : '0);
      held_part[v+1] = held_part[v] + WideW'(held_q[v]);
      flight_part[v+1] = flight_part[v]
          + ((u_credit.pay_q.valid && u_credit.pay_q.vc == VcW'(v))
             ? WideW'(u_credit.pay_q.count) : '0)
          + WideW'(u_acct.free_q[0].valid && u_acct.free_q[0].vc == VcW'(v))
          + WideW'(u_acct.free_q[1].valid && u_acct.free_q[1].vc == VcW'(v));
      acct_part[v+1] = acct_part[v] + acct_expect[v];
      next_shared_part[v+1] = next_shared_part[v]
          + ((next > AcctReserve) ? WideW'(next - AcctReserve) : '0);
      base_shared_part[v+1] = base_shared_part[v];
      if (base > AcctReserve) begin
        base_shared_part[v+1] = base_shared_part[v] + BaseSumW'(base - AcctReserve);
      end
      next_held_part[v+1] = next_held_part[v] + WideW'(held_d[v]);
      owed_max_part[v+1] = owed_max_part[v] + WideW'(owed_at_start(v));
    end
  end

  // Each relation holds where its per-VC condition does (exact counts, no wrap of a count,
  // owed within the advertisement). The selections by VC index are what the partial sums
  // must add up to.
  logic [NumVcs-1:0] used_exact;
  logic [NumVcs-1:0] owed_range;
  logic [NumVcs-1:0] held_room;
  logic [NumVcs-1:0] base_room;
  logic [NumVcs:0][PartCount-1:0] part_ok;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      used_exact[v] = WideW'(u_acct.used_q[v]) == acct_expect[v];
      owed_range[v] = CountW'(u_credit.owed_q[v]) <= owed_at_start(v);
      held_room[v] = held_q[v] < CountW'(IbufSlots) && CountW'(frees[v]) <= held_q[v];
      base_room[v] = u_acct.base[v] <= u_acct.used_q[v] && u_acct.base[v] < AcctW'(255);
    end
    for (int k = 0; k <= NumVcs; k++) begin
      logic [WideW-1:0] flight_ref;
      logic [WideW-1:0] free_ref;
      logic             below;
      below = k > 32'(flit_vc_i);
      flight_ref = ((u_credit.pay_q.valid && k > 32'(u_credit.pay_q.vc))
                    ? WideW'(u_credit.pay_q.count) : '0)
          + WideW'(u_acct.free_q[0].valid && k > 32'(u_acct.free_q[0].vc))
          + WideW'(u_acct.free_q[1].valid && k > 32'(u_acct.free_q[1].vc));
      free_ref = WideW'(free_i[0].valid && !free_residue_i[0] && k > 32'(free_i[0].vc))
          + WideW'(free_i[1].valid && !free_residue_i[1] && k > 32'(free_i[1].vc));
      part_ok[k][0] = used_part[k] == reserve_part[k] + shared_part[k]
          && reserve_part[k] + WideW'(below && u_acct.used_q[flit_vc_i] < AcctReserve)
             <= WideW'(k * VcReserve)
          && (!below || shared_part[k] >= ((u_acct.used_q[flit_vc_i] > AcctReserve)
                                           ? WideW'(u_acct.used_q[flit_vc_i] - AcctReserve)
                                           : '0));
      part_ok[k][1] = used_exact != '1 || used_part[k] == acct_part[k];
      part_ok[k][2] = flight_part[k] == flight_ref;
      part_ok[k][3] = base_room != '1
          || (next_shared_part[k] == WideW'(base_shared_part[k])
                                     + WideW'(below && u_acct.write_shared)
              && WideW'(base_shared_part[k]) <= shared_part[k]);
      part_ok[k][4] = held_room != '1 || start
          || next_held_part[k] + free_ref == held_part[k] + WideW'(below && write);
      part_ok[k][5] = owed_range != '1 || WideW'(owed_part[k]) <= owed_max_part[k];
      part_ok[k][6] = acct_part[k] == held_part[k] + WideW'(owed_part[k]) + flight_part[k];
    end
  end

  logic [PartCount-1:0] part_mask;
  logic [NumVcs-1:0]    part_step;

  // The two sums tasks prove different relations, because they need different solver
  // settings.
`ifdef FV_SLOT_PARTS
  assign part_mask = PartCount'(`FV_SLOT_PARTS);
`else
  assign part_mask = '1;
`endif

  always_comb begin
    for (int k = 0; k < NumVcs; k++) begin
      part_step[k] = (part_ok[k] & part_mask) != part_mask
          || (part_ok[k+1] & part_mask) == part_mask;
    end
  end

`ifdef FV_SLOT_SUMS
  part_first_p: assert property (@(posedge clk_i) (part_ok[0] & part_mask) == part_mask);
  part_step_p: assert property (@(posedge clk_i) part_step == '1);
  base_shared_p:
  assert property (@(posedge clk_i) base_shared_part[NumVcs] == u_acct.base_shared);
`else
  // Proved by the sums tasks.
  parts_m:
  assume property (@(posedge clk_i) part_ok[NumVcs] == '1
                   && base_shared_part[NumVcs] == u_acct.base_shared);

  logic acct_idle;
  logic owed_idle;
  logic [NumVcs-1:0] used_bound;

  always_comb begin
    acct_idle = !u_acct.free_q[0].valid && !u_acct.free_q[1].valid;
    owed_idle = !u_credit.pay_q.valid && u_credit.payable_q == '0;
    for (int v = 0; v < NumVcs; v++) begin
      used_bound[v] = u_acct.used_q[v] <= AcctW'(VcReserve + SharedSlots);
      acct_idle &= CountW'(u_acct.used_q[v]) == owed_at_start(v);
      owed_idle &= CountW'(u_credit.owed_q[v]) == owed_at_start(v);
    end
  end

  // The counts task proves these, and the free-slot task takes them as given.
`ifdef FV_SLOT_COUNTS
`define FV_SLOT_FACT(name, prop) name: assert property (@(posedge clk_i) prop);
`else
`define FV_SLOT_FACT(name, prop) name: assume property (@(posedge clk_i) prop);
`endif
  `FV_SLOT_FACT(used_h, !rst_ni || !session_q || used_exact == '1)
  `FV_SLOT_FACT(acct_idle_h, !rst_ni || session_q || acct_idle)
  `FV_SLOT_FACT(owed_idle_h, !rst_ni || session_q || owed_idle)
  `FV_SLOT_FACT(owed_range_h, !rst_ni || owed_range == '1)
  `FV_SLOT_FACT(used_bound_h, !rst_ni || used_bound == '1)
  `FV_SLOT_FACT(shared_h,
                !rst_ni || (WideW'(u_acct.shared_q) == shared_part[NumVcs]
                            && u_acct.shared_q <= AcctW'(SharedSlots)))
  `FV_SLOT_FACT(held_total_h,
                !rst_ni || !session_q || WideW'(held_total_q) == held_part[NumVcs])
`undef FV_SLOT_FACT
`endif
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

`undef FV_ACCT

endmodule
