// Per-VC order of written packets, their route results, and the release and discard decisions.
module okr_rx_order
  import okr_pkg::*;
#(
    parameter int unsigned DestLowW = 13,
    parameter int unsigned Depth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    // Flits written this cycle
    input logic acc_i,
    input logic [VcW-1:0] acc_vc_i,
    input logic acc_first_i,
    input logic acc_last_i,
    input logic [TimeW-1:0] acc_arrival_i,
    input logic [DestLowW-1:0] acc_dest_i,
    // Open packets found bad, by VC
    input logic [NumVcs-1:0] kill_i,
    input cause_e [NumVcs-1:0] kill_cause_i,  // counted at its discard, else CauseNone
    input logic force_i,  // a first flit arrives on force_vc_i
    input logic [VcW-1:0] force_vc_i,
    input logic truncate_i,  // and it truncates the open packet of force_vc_i
    // Route results
    input route_rsp_t route_rsp_i,
    // Decisions
    output ibuf_rel_t rel_o,
    output ibuf_disc_t disc_o,
    output err_rec_t disc_rec_o,  // fault counted with this discard
    // Status
    output logic [NumVcs-1:0] full_o,
    output logic [NumVcs-1:0][DestLowW-1:0] open_dest_o
);

  `include "okr_assert.svh"

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef struct packed {
    logic                closed;   // last flit written
    logic                gone;     // found bad while open, its flits discarded as open
    logic                routed;
    logic                ok;
    cause_e              cause;
    logic [RowW-1:0]     out_row;
    logic [ColW-1:0]     out_col;
    logic [VcW-1:0]      out_vc;
    logic [LenW-1:0]     len;
    logic [TimeW-1:0]    arrival;
    logic [DestLowW-1:0] dest;
  } pkt_entry_t;

  pkt_entry_t entry_q[NumVcs][Depth];
  logic [NumVcs-1:0][PtrW-1:0] head_q;
  logic [NumVcs-1:0][PtrW-1:0] tail_q;
  logic [NumVcs-1:0][PtrW-1:0] route_ptr_q;
  logic [NumVcs-1:0][CountW-1:0] count_q;
  logic [NumVcs-1:0][CountW-1:0] await_q;  // entries still waiting for a route result
  logic [NumVcs-1:0] pend_q;  // open discard not yet issued
  cause_e [NumVcs-1:0] pend_cause_q;
  logic [NumVcs-1:0][DestLowW-1:0] pend_dest_q;
  pkt_entry_t [NumVcs-1:0] head_entry_q;  // copy of the entry at head_q
  pkt_entry_t [NumVcs-1:0] head_entry_d;
  logic [NumVcs-1:0] rel_req_q;
  logic [NumVcs-1:0] rel_req_d;
  logic [NumVcs-1:0] disc_mask_q;  // u_disc_arb's priority mask
  logic [NumVcs-1:0] disc_mask_d;

  pkt_entry_t new_entry;
  logic [NumVcs-1:0][CountW-1:0] count_d;
  logic [NumVcs-1:0] pend_d;
  logic [NumVcs-1:0][PtrW-1:0] open_idx;
  logic [NumVcs-1:0] head_rel;
  logic [NumVcs-1:0] head_disc;
  logic [NumVcs-1:0] head_skip;
  logic [NumVcs-1:0] push;
  logic [NumVcs-1:0] append;
  logic [NumVcs-1:0] route_hit;
  logic [NumVcs-1:0] pop;
  cause_e route_cause;

  // HEAD AND OPEN ENTRIES
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      open_idx[v] = tail_q[v] - PtrW'(1);
      open_dest_o[v] = entry_q[v][open_idx[v]].dest;
      full_o[v] = (count_q[v] == CountW'(Depth));
      head_rel[v] = (count_q[v] != '0) && head_entry_q[v].closed && !head_entry_q[v].gone &&
                    head_entry_q[v].routed && head_entry_q[v].ok;
      head_disc[v] = (count_q[v] != '0) && head_entry_q[v].closed && !head_entry_q[v].gone &&
                     head_entry_q[v].routed && !head_entry_q[v].ok;
      head_skip[v] = (count_q[v] != '0) && head_entry_q[v].gone && head_entry_q[v].routed;
      push[v] = acc_i && acc_first_i && (acc_vc_i == VcW'(v));
      append[v] = acc_i && !acc_first_i && (acc_vc_i == VcW'(v));
      route_hit[v] = route_rsp_i.valid && (route_rsp_i.in_vc == VcW'(v));
    end
  end

  // Only the four route-unit causes are counted here. A failed result with any other cause
  // is counted as an unknown destination, so the discard is never left uncounted.
  always_comb begin
    unique case (route_rsp_i.cause)
      CauseUnknownDest, CauseTableUncorr, CauseBadVc, CauseBadTurn: route_cause = route_rsp_i.cause;
      default: route_cause = CauseUnknownDest;
    endcase
  end

  // DISCARD ARBITRATION
  // A first flit on a VC whose open discard is still pending takes the discard port in its
  // own cycle, because the buffer starts the new chain with that write.
  logic [NumVcs-1:0] forced_onehot;
  logic forced;
  logic [NumVcs-1:0] disc_req;
  logic [NumVcs-1:0] disc_rr_grant;
  logic disc_rr_valid;
  logic [NumVcs-1:0] disc_onehot;
  logic [NumVcs-1:0] disc_open_onehot;
  logic [VcW-1:0] disc_vc;
  logic disc_open;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      forced_onehot[v] = force_i && (force_vc_i == VcW'(v)) && (pend_q[v] || truncate_i);
    end
  end

  assign forced   = |forced_onehot;
  assign disc_req = pend_q | head_disc;

  okr_rr_arb #(
      .N(NumVcs)
  ) u_disc_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (disc_req),
      .advance_i(!forced),
      .grant_o  (disc_rr_grant),
      .valid_o  (disc_rr_valid)
  );

  always_comb begin
    disc_onehot = forced ? forced_onehot : disc_rr_grant;
    disc_open_onehot = forced ? forced_onehot : (disc_rr_grant & pend_q);
    disc_open = |disc_open_onehot;
    disc_vc = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (disc_onehot[v]) begin
        disc_vc = VcW'(v);
      end
    end

    disc_o = '0;
    disc_o.valid = forced || disc_rr_valid;
    disc_o.vc = disc_vc;
    disc_o.open = disc_open;

    disc_rec_o = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (forced_onehot[v] && truncate_i) begin
        disc_rec_o.cause  = CauseTruncation;
        disc_rec_o.detail = {VcW'(v), open_dest_o[v]};
      end else if (disc_open_onehot[v]) begin
        disc_rec_o.cause  = pend_cause_q[v];
        disc_rec_o.detail = {VcW'(v), pend_dest_q[v]};
      end else if (disc_onehot[v]) begin
        disc_rec_o.cause  = head_entry_q[v].cause;
        disc_rec_o.detail = {VcW'(v), head_entry_q[v].dest};
      end
    end
    disc_rec_o.valid = (disc_rec_o.cause != CauseNone);
  end

  // RELEASE ARBITRATION
  // The forced discard depends on the rx flit and arrives late, so it does not steer the
  // arbiter. A release that meets a forced discard on its own VC is held for one cycle.
  // The request comes from a register, so the release path starts at flops.
  logic [NumVcs-1:0] rel_req;
  logic [NumVcs-1:0] rel_grant;
  logic rel_any;
  logic rel_held;
  logic rel_valid;

  assign rel_req   = rel_req_q;
  assign rel_held  = |(rel_grant & forced_onehot);
  assign rel_valid = rel_any && !rel_held;

  okr_rr_arb #(
      .N(NumVcs)
  ) u_rel_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rel_req),
      .advance_i(!rel_held),
      .grant_o  (rel_grant),
      .valid_o  (rel_any)
  );

  always_comb begin
    rel_o = '0;
    rel_o.valid = rel_valid;
    for (int v = 0; v < NumVcs; v++) begin
      if (rel_grant[v]) begin
        rel_o.vc = VcW'(v);
        rel_o.desc.out_row = head_entry_q[v].out_row;
        rel_o.desc.out_col = head_entry_q[v].out_col;
        rel_o.desc.out_vc = head_entry_q[v].out_vc;
        rel_o.desc.len = head_entry_q[v].len;
        rel_o.desc.arrival = head_entry_q[v].arrival;
      end
    end

    for (int v = 0; v < NumVcs; v++) begin
      pop[v] = (rel_grant[v] && !rel_held) || head_skip[v] ||
               (disc_rr_grant[v] && !forced && !pend_q[v]);
    end
  end

  // ENTRY STORAGE
  // Entries are written whole at the header, so the storage needs no reset.
  assign new_entry = '{
          closed: acc_last_i,
          gone: 1'b0,
          routed: 1'b0,
          ok: 1'b0,
          cause: CauseNone,
          out_row: '0,
          out_col: '0,
          out_vc: '0,
          len: LenW'(1),
          arrival: acc_arrival_i,
          dest: acc_dest_i
      };

  always_ff @(posedge clk_i) begin
    for (int v = 0; v < NumVcs; v++) begin
      if (push[v]) begin
        entry_q[v][tail_q[v]] <= new_entry;
      end
      if (append[v]) begin
        entry_q[v][open_idx[v]].len <= entry_q[v][open_idx[v]].len + LenW'(1);
        entry_q[v][open_idx[v]].closed <= acc_last_i;
      end
      if (kill_i[v]) begin
        entry_q[v][open_idx[v]].gone <= 1'b1;
      end
      if (route_hit[v]) begin
        entry_q[v][route_ptr_q[v]].routed <= 1'b1;
        entry_q[v][route_ptr_q[v]].ok <= route_rsp_i.ok;
        entry_q[v][route_ptr_q[v]].cause <= route_rsp_i.ok ? CauseNone : route_cause;
        entry_q[v][route_ptr_q[v]].out_row <= route_rsp_i.out_row;
        entry_q[v][route_ptr_q[v]].out_col <= route_rsp_i.out_col;
        entry_q[v][route_ptr_q[v]].out_vc <= route_rsp_i.out_vc;
      end
    end
  end

  // POINTERS AND PENDING DISCARDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      route_ptr_q <= '0;
      count_q <= '0;
      await_q <= '0;
      pend_q <= '0;
      pend_cause_q <= {NumVcs{CauseNone}};
      pend_dest_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (push[v]) begin
          tail_q[v] <= tail_q[v] + PtrW'(1);
        end
        if (pop[v]) begin
          head_q[v] <= head_q[v] + PtrW'(1);
        end
        if (route_hit[v]) begin
          route_ptr_q[v] <= route_ptr_q[v] + PtrW'(1);
        end
        await_q[v] <= await_q[v] + CountW'(push[v]) - CountW'(route_hit[v]);
        if (kill_i[v] && !forced_onehot[v]) begin
          pend_cause_q[v] <= kill_cause_i[v];
          pend_dest_q[v]  <= open_dest_o[v];
        end
      end
      count_q <= count_d;
      pend_q  <= pend_d;
    end
  end

  // NEXT HEAD ENTRY
  // The head entry is kept in flops with this cycle's writes applied, in the storage's
  // order, so that the release and discard decisions never read the storage.
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [PtrW-1:0] second;
      logic [PtrW-1:0] next_head;
      second = head_q[v] + PtrW'(1);
      next_head = pop[v] ? second : head_q[v];
      count_d[v] = count_q[v] + CountW'(push[v]) - CountW'(pop[v]);

      head_entry_d[v] = pop[v] ? entry_q[v][second] : head_entry_q[v];
      if (push[v] && tail_q[v] == next_head) begin
        head_entry_d[v] = new_entry;
      end
      if (append[v] && open_idx[v] == next_head) begin
        head_entry_d[v].len = head_entry_d[v].len + LenW'(1);
        head_entry_d[v].closed = acc_last_i;
      end
      if (kill_i[v] && open_idx[v] == next_head) begin
        head_entry_d[v].gone = 1'b1;
      end
      if (route_hit[v] && route_ptr_q[v] == next_head) begin
        head_entry_d[v].routed = 1'b1;
        head_entry_d[v].ok = route_rsp_i.ok;
        head_entry_d[v].cause = route_rsp_i.ok ? CauseNone : route_cause;
        head_entry_d[v].out_row = route_rsp_i.out_row;
        head_entry_d[v].out_col = route_rsp_i.out_col;
        head_entry_d[v].out_vc = route_rsp_i.out_vc;
      end

      pend_d[v] = pend_q[v];
      if (disc_open_onehot[v]) begin
        pend_d[v] = 1'b0;
      end
      if (kill_i[v] && !forced_onehot[v]) begin
        pend_d[v] = 1'b1;
      end
    end
  end

  // NEXT RELEASE REQUEST
  // A VC whose open discard wins the discard arbiter cannot release in that cycle. The
  // arbiter's mask is tracked here to find next cycle's winner one cycle early.
  logic [NumVcs-1:0] head_rel_d;
  logic [NumVcs-1:0] disc_req_d;
  logic [NumVcs-1:0] disc_grant_d;
  logic [NumVcs-1:0] disc_masked_d;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      head_rel_d[v] = (count_d[v] != '0) && head_entry_d[v].closed && !head_entry_d[v].gone &&
                      head_entry_d[v].routed && head_entry_d[v].ok;
      disc_req_d[v] = pend_d[v] || ((count_d[v] != '0) && head_entry_d[v].closed &&
                      !head_entry_d[v].gone && head_entry_d[v].routed && !head_entry_d[v].ok);
    end

    disc_mask_d = disc_mask_q;
    if (!forced && disc_rr_valid) begin
      disc_mask_d = ~((disc_rr_grant << 1) - NumVcs'(1));
    end

    disc_masked_d = disc_req_d & disc_mask_d;
    disc_grant_d  = '0;
    for (int v = NumVcs - 1; v >= 0; v--) begin
      if ((disc_masked_d != '0) ? disc_masked_d[v] : disc_req_d[v]) begin
        disc_grant_d    = '0;
        disc_grant_d[v] = 1'b1;
      end
    end

    rel_req_d = head_rel_d & ~(disc_grant_d & pend_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_entry_q <= '0;
      rel_req_q    <= '0;
      disc_mask_q  <= '1;
    end else begin
      head_entry_q <= head_entry_d;
      rel_req_q    <= rel_req_d;
      disc_mask_q  <= disc_mask_d;
    end
  end

  // ASSERTIONS
`ifndef OKR_NO_ASSERT
  // Route results and decisions counted apart from the entry bits.
  logic [NumVcs-1:0][CountW:0] responded_q;
  logic [NumVcs-1:0][CountW:0] decided_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      responded_q <= '0;
      decided_q   <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        responded_q[v] <= responded_q[v] + (CountW + 1)'(route_hit[v]);
        decided_q[v]   <= decided_q[v] + (CountW + 1)'(pop[v]);
      end
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_checks
    `OKR_ASSERT(no_push_when_full_a, push[v] |-> !full_o[v])
    `OKR_ASSERT(route_has_entry_a, route_hit[v] |-> await_q[v] != '0)
    `OKR_ASSERT(no_release_before_route_a, pop[v] |-> responded_q[v] != decided_q[v])
    `OKR_ASSERT(release_after_last_a,
                rel_grant[v] && rel_o.valid |-> head_entry_q[v].closed && !head_entry_q[v].gone)
    `OKR_ASSERT(no_kill_over_pending_a, kill_i[v] |-> !pend_q[v])
    `OKR_ASSERT(truncate_kills_a,
                truncate_i && force_vc_i == VcW'(v) |-> force_i && kill_i[v] &&
                                                       kill_cause_i[v] == CauseTruncation)
    `OKR_ASSERT(kill_open_only_a, kill_i[v] |-> count_q[v] != '0 && !entry_q[v][open_idx[v]].closed)
    `OKR_ASSERT(append_open_only_a,
                append[v] |-> count_q[v] != '0 && !entry_q[v][open_idx[v]].closed &&
                              !entry_q[v][open_idx[v]].gone)
    `OKR_ASSERT(head_copy_a, count_q[v] != '0 |-> head_entry_q[v] == entry_q[v][head_q[v]])
  end
  `OKR_ASSERT(rel_req_a, rel_req_q == (head_rel & ~(disc_rr_grant & pend_q)))
  `OKR_ASSERT(disc_mask_a, disc_mask_q == u_disc_arb.mask_q)
  `OKR_ASSERT(rel_onehot_a, $onehot0(rel_grant))
  `OKR_ASSERT(rel_in_req_a, rel_o.valid |-> (rel_grant & rel_req) != '0)
  `OKR_ASSERT(disc_onehot_a, $onehot0(disc_onehot))
  `OKR_ASSERT(rel_disc_apart_a, rel_o.valid && disc_o.valid |-> rel_o.vc != disc_o.vc)
  `OKR_ASSERT(route_cause_known_a,
              route_rsp_i.valid && !route_rsp_i.ok |-> route_cause == route_rsp_i.cause)
  `OKR_ASSERT(rel_known_a, rel_o.valid |-> !$isunknown(rel_o.desc))
`endif

endmodule
