// Coalesced rx credit return: per-VC pending counts, one (VC, count) sent per cycle.
module okr_rx_credit
  import okr_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               session_i,  // rx session active this cycle
    input  vc_credit_t         drop_i,     // dropped flit that is credited
    input  vc_credit_t   [1:0] free_i,     // slots freed by the input buffer
    output link_credit_t       credit_o
);

  `include "okr_assert.svh"

  localparam int unsigned PendW = 8;
  localparam logic [PendW-1:0] PendMax = '1;
  localparam logic [CreditCntW-1:0] CountMax = '1;

  logic [NumVcs-1:0][PendW-1:0] pending_q;
  logic [NumVcs-1:0][PendW-1:0] pending_d;
  logic [NumVcs-1:0][1:0] inc;
  logic [NumVcs-1:0] has_pending;
  logic [NumVcs-1:0] grant;
  logic grant_valid;
  logic [VcW-1:0] send_vc;
  logic [PendW-1:0] send_pending;
  logic [CreditCntW-1:0] send_count;
  link_credit_t credit_d;
  link_credit_t credit_q;

  // INCREMENTS
  // The drop credit comes late in the rx check cycle, so it is registered before the add.
  // A credit that lands one cycle after the session ends is dropped with the rest.
  vc_credit_t drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      drop_q <= drop_i;
    end
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      inc[v] = 2'(drop_q.valid && drop_q.vc == VcW'(v)) +
               2'(free_i[0].valid && free_i[0].vc == VcW'(v)) +
               2'(free_i[1].valid && free_i[1].vc == VcW'(v));
      has_pending[v] = (pending_q[v] != '0);
    end
  end

  // VC SELECTION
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
  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_checks
    `OKR_ASSERT(pending_no_saturation_a,
                session_i |-> {1'b0, pending_q[v]} + (PendW + 1)'(inc[v]) <= (PendW + 1)'(PendMax))
  end
  `OKR_ASSERT(credit_count_nonzero_a, credit_o.valid |-> credit_o.count != '0)
`endif

endmodule
