// Rx credit return: owed credits of the session, pending counts by VC, one (VC, count) per cycle.
module okr_rx_credit
  import okr_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    session_i,        // rx session active this cycle
    input  logic                    start_i,          // and it starts in this cycle
    input  vc_credit_t              drop_i,           // dropped flit that is credited
    input  vc_credit_t   [     1:0] free_i,           // slots freed by the input buffer
    input  logic         [     1:0] free_residue_i,
    input  logic         [OccW-1:0] residue_count_i,
    output link_credit_t            pay_o,            // owed credits paid, to the accounting
    output link_credit_t            credit_o
);

  `include "okr_assert.svh"

  localparam int unsigned PendW = 8;
  localparam int unsigned OwedW = 8;
  localparam logic [PendW-1:0] PendMax = '1;
  localparam logic [CreditCntW-1:0] CountMax = '1;
  localparam logic [OwedW-1:0] OwedReserve = OwedW'(VcReserve);
  localparam logic [OwedW-1:0] OwedFirst = OwedW'(VcReserve + SharedSlots);

  // OWED CREDITS
  // Outside a session every VC owes its full advertisement, so a session starts owing it.
  // The payable count is loaded in the cycle after the start, once the residue count of
  // the input buffer holds the slots taken at the start.
  logic [NumVcs-1:0][OwedW-1:0] owed_q;
  logic [NumVcs-1:0][OwedW-1:0] owed_d;
  logic [OccW-1:0] payable_q;
  logic [OccW-1:0] payable_d;
  logic load_q;
  logic [1:0] residue_frees;

  function automatic logic [OwedW-1:0] owed_at_start(int unsigned vc);
    return (vc == 0) ? OwedFirst : OwedReserve;
  endfunction

  // A free in the start cycle is neither a session free nor a residue free, because the
  // slot is already counted free when the payable count is loaded.
  logic [1:0] session_free;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      session_free[k] = free_i[k].valid && !free_residue_i[k] && !start_i;
    end
  end

  assign residue_frees = 2'(free_residue_i[0]) + 2'(free_residue_i[1]);

  // PAY ORDER
  // VC 0's reserve, the reserves of VCs 1 to 7, then VC 0's shared pool. A residue of up
  // to the shared pool therefore holds back only VC 0.
  logic reserve_first;
  logic [NumVcs-1:0] reserve_owed;
  logic pay_valid;
  logic [VcW-1:0] pay_vc;
  logic [OwedW-1:0] pay_left;
  logic [CreditCntW-1:0] pay_count;
  link_credit_t pay_q;

  always_comb begin
    reserve_first   = (owed_q[0] > OwedFirst - OwedReserve);
    reserve_owed[0] = reserve_first;
    for (int v = 1; v < NumVcs; v++) begin
      reserve_owed[v] = (owed_q[v] != '0);
    end

    pay_vc   = '0;
    pay_left = owed_q[0];
    if (reserve_first) begin
      pay_left = owed_q[0] - (OwedFirst - OwedReserve);
    end else begin
      for (int v = NumVcs - 1; v >= 1; v--) begin
        if (reserve_owed[v]) begin
          pay_vc   = VcW'(v);
          pay_left = owed_q[v];
        end
      end
    end
    pay_valid = session_i && (payable_q != '0) && (pay_left != '0);

    pay_count = CountMax;
    if (pay_left < OwedW'(pay_count)) begin
      pay_count = CreditCntW'(pay_left);
    end
    if (payable_q < OccW'(pay_count)) begin
      pay_count = CreditCntW'(payable_q);
    end
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      owed_d[v] = owed_q[v];
      if (!session_i) begin
        owed_d[v] = owed_at_start(v);
      end else if (pay_valid && pay_vc == VcW'(v)) begin
        owed_d[v] = owed_q[v] - OwedW'(pay_count);
      end
    end

    if (!session_i || start_i) begin
      payable_d = '0;
    end else if (load_q) begin
      payable_d = OccW'(IbufSlots) - residue_count_i + OccW'(residue_frees);
    end else begin
      payable_d = payable_q + OccW'(residue_frees) - (pay_valid ? OccW'(pay_count) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int v = 0; v < NumVcs; v++) begin
        owed_q[v] <= owed_at_start(v);
      end
      payable_q <= '0;
      load_q    <= 1'b0;
      pay_q     <= '0;
    end else begin
      owed_q    <= owed_d;
      payable_q <= payable_d;
      load_q    <= session_i && start_i;
      pay_q     <= '0;
      if (pay_valid) begin
        pay_q.valid <= 1'b1;
        pay_q.vc    <= pay_vc;
        pay_q.count <= pay_count;
      end
    end
  end

  assign pay_o = pay_q;

  // INCREMENTS
  // The drop credit comes late in the rx check cycle, so it is registered before the add.
  // A credit that lands one cycle after the session ends is dropped with the rest.
  vc_credit_t drop_q;
  logic [NumVcs-1:0][CreditCntW:0] inc;
  logic [NumVcs-1:0] has_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      drop_q <= drop_i;
    end
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      inc[v] = (CreditCntW + 1)'(drop_q.valid && drop_q.vc == VcW'(v)) +
               (CreditCntW + 1)'(session_free[0] && free_i[0].vc == VcW'(v)) +
               (CreditCntW + 1)'(session_free[1] && free_i[1].vc == VcW'(v));
      if (pay_o.valid && pay_o.vc == VcW'(v)) begin
        inc[v] = inc[v] + (CreditCntW + 1)'(pay_o.count);
      end
    end
  end

  // VC SELECTION
  logic [NumVcs-1:0][PendW-1:0] pending_q;
  logic [NumVcs-1:0][PendW-1:0] pending_d;
  logic [NumVcs-1:0] grant;
  logic grant_valid;
  logic [VcW-1:0] send_vc;
  logic [PendW-1:0] send_pending;
  logic [CreditCntW-1:0] send_count;
  link_credit_t credit_d;
  link_credit_t credit_q;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      has_pending[v] = (pending_q[v] != '0);
    end
  end

  okr_rr_arb #(
      .N(NumVcs)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (has_pending),
      .advance_i(session_i),
      .grant_o  (grant),
      .valid_o  (grant_valid)
  );

  always_comb begin
    send_vc = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (grant[v]) begin
        send_vc = VcW'(v);
      end
    end
    send_pending = pending_q[send_vc];
    send_count   = (send_pending > PendW'(CountMax)) ? CountMax : CreditCntW'(send_pending);
  end

  // PENDING COUNTS
  // Counts saturate rather than wrap, so a misbehaving upstream that floods dropped flits
  // cannot turn a large pending count into a small one.
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [PendW:0] sum;
      sum = {1'b0, pending_q[v]} + (PendW + 1)'(inc[v]);
      if (grant[v]) begin
        sum = sum - (PendW + 1)'(send_count);
      end
      if (!session_i) begin
        pending_d[v] = '0;
      end else if (sum > (PendW + 1)'(PendMax)) begin
        pending_d[v] = PendMax;
      end else begin
        pending_d[v] = sum[PendW-1:0];
      end
    end
  end

  always_comb begin
    credit_d = '0;
    if (session_i && grant_valid) begin
      credit_d.valid = 1'b1;
      credit_d.vc = send_vc;
      credit_d.count = send_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      credit_q  <= '0;
    end else begin
      pending_q <= pending_d;
      credit_q  <= credit_d;
    end
  end

  assign credit_o = credit_q;

  // ASSERTIONS
`ifndef OKR_NO_ASSERT
  logic [OccW:0] owed_total;
  logic [OccW:0] held_back;  // payable plus residue
  always_comb begin
    held_back  = (OccW + 1)'(payable_q) + (OccW + 1)'(residue_count_i);
    owed_total = '0;
    for (int v = 0; v < NumVcs; v++) begin
      owed_total = owed_total + (OccW + 1)'(owed_q[v]);
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_checks
    `OKR_ASSERT(pending_no_saturation_a,
                session_i |-> {1'b0, pending_q[v]} + (PendW + 1)'(inc[v]) <= (PendW + 1)'(PendMax))
    `OKR_ASSERT(owed_bound_a, owed_q[v] <= owed_at_start(v))
  end
  `OKR_ASSERT(reserves_paid_first_a,
              pay_valid && pay_vc == '0 && !reserve_first |-> reserve_owed == '0)
  `OKR_ASSERT(pay_within_segment_a,
              pay_valid && pay_vc == '0 && reserve_first |-> OwedW'(pay_count) <= OwedReserve)
  `OKR_ASSERT(credit_count_nonzero_a, credit_o.valid |-> credit_o.count != '0)
  `OKR_ASSERT(pay_count_nonzero_a, pay_valid |-> pay_count != '0)
  `OKR_ASSERT(payable_within_owed_a, session_i && !load_q |-> held_back <= owed_total)
  `OKR_ASSERT(owed_is_payable_plus_residue_a,
              session_i && !load_q && !start_i |-> held_back == owed_total)
  `OKR_ASSERT(residue_frees_in_session_a,
              session_i && !start_i |-> 32'(residue_frees) <= 32'(residue_count_i))

  // OWED CREDIT CONSERVATION
  // Per VC, the owed credits paid so far in the session and those still owed make up the
  // advertisement, so no owed credit is paid twice or lost.
  logic [NumVcs-1:0][OwedW-1:0] paid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paid_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (!session_i) begin
          paid_q[v] <= '0;
        end else if (pay_o.valid && pay_o.vc == VcW'(v)) begin
          paid_q[v] <= paid_q[v] + OwedW'(pay_o.count);
        end
      end
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_owed_checks
    `OKR_ASSERT(owed_conserved_a,
                session_i |-> (OwedW + 1)'(owed_q[v]) + (OwedW + 1)'(paid_q[v])
                              + ((pay_o.valid && pay_o.vc == VcW'(v)) ? (OwedW + 1)'(pay_o.count) : '0)
                              == (OwedW + 1)'(owed_at_start(
                    v
                )))
  end
`endif

endmodule
