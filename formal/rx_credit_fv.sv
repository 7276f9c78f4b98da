// Formal harness: rx credit conservation of one port, slot accounting with the credit return.
module okr_rx_credit_fv
  import okr_pkg::*;
(
    input logic                  clk_i,
    input logic                  session_i,
    input logic                  flit_valid_i,
    input logic       [VcW-1:0]  flit_vc_i,
    input logic                  flit_write_i,  // kept, else dropped by a check
    input vc_credit_t [    1:0]  free_i
);

  localparam int unsigned CountW = 10;

  // RESET
  // The initial value is formal-only. It holds reset in the first cycle and never again.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // DESIGN
  // The glue is the ingress checker's: a flit with a slot is written or dropped with a
  // credit, and a flit without one is an overrun and not credited.
  logic              session;
  logic              active;
  logic              write;
  vc_credit_t        drop;
  logic [NumVcs-1:0] slot_avail;
  logic              acct_empty;
  link_credit_t      credit;

  assign session = rst_ni && session_i;
  assign active = flit_valid_i && session;
  assign write = active && flit_write_i && slot_avail[flit_vc_i];
  assign drop.valid = active && !write && slot_avail[flit_vc_i];
  assign drop.vc = flit_vc_i;

  okr_rx_acct u_acct (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (write),
      .wr_vc_i     (flit_vc_i),
      .free_i      (free_i),
      .slot_avail_o(slot_avail),
      .empty_o     (acct_empty)
  );

  okr_rx_credit u_credit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .session_i(session),
      .drop_i   (drop),
      .free_i   (free_i),
      .credit_o (credit)
  );

  // UPSTREAM AND BUFFER MODEL
  // The upstream counts flits sent and not yet credited in this session. The input buffer
  // holds written flits until it frees them.
  logic [NumVcs-1:0][CountW-1:0] upstream_q;
  logic [NumVcs-1:0][CountW-1:0] upstream_d;
  logic [NumVcs-1:0][CountW-1:0] held_q;
  logic [NumVcs-1:0][CountW-1:0] held_d;
  logic [NumVcs-1:0][       1:0] frees;
  logic              session_q;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      frees[v] = 2'(free_i[0].valid && free_i[0].vc == VcW'(v))
          + 2'(free_i[1].valid && free_i[1].vc == VcW'(v));
      held_d[v] = held_q[v] + CountW'(write && flit_vc_i == VcW'(v)) - CountW'(frees[v]);
      upstream_d[v] = upstream_q[v];
      if (!session) begin
        upstream_d[v] = '0;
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
      upstream_q <= '0;
      held_q     <= '0;
      session_q  <= 1'b0;
    end else begin
      upstream_q <= upstream_d;
      held_q     <= held_d;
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
  // The buffer frees only flits it holds. A session starts only while the buffer is empty
  // (ready_o), and the upstream's credit state is at reset then.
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
                       && frees[free_i[1].vc] <= 2'(held_q[free_i[1].vc])));
  session_start_m:
  assume property (@(posedge clk_i) !rst_ni || session_q || !session_i || held_q == '0);

  // PROPERTIES
  // Within a session, for every VC, flits sent minus credits returned equals the flits the
  // buffer holds plus credits pending, the registered drop and the credit on the wire. No
  // flit of an honest upstream finds its VC without a slot, and the shared pool holds.
  logic [NumVcs-1:0] conserved;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      conserved[v] = upstream_q[v] == held_q[v] + CountW'(u_credit.pending_q[v])
          + CountW'(u_credit.drop_q.valid && u_credit.drop_q.vc == VcW'(v))
          + ((credit.valid && credit.vc == VcW'(v)) ? CountW'(credit.count) : '0);
    end
  end

`ifdef FV_POOL
  // The conservation task proves these without the pool properties.
  conserved_m: assume property (@(posedge clk_i) !rst_ni || !session || conserved == '1);
  no_overrun_p: assert property (@(posedge clk_i) !active || slot_avail[flit_vc_i]);
  shared_pool_p: assert property (@(posedge clk_i) !rst_ni || u_acct.shared_q <= SharedSlots);
`else
  conserved_p: assert property (@(posedge clk_i) !rst_ni || !session || conserved == '1);
`endif

  // HELPERS
  // The unit's counts against the model, and the registers that follow the inputs, keep the
  // induction from starting in a state that no run can reach.
  logic [NumVcs-1:0] used_match;
  logic [CountW+3:0] held_shared;
  vc_credit_t        drop_q;

  always_comb begin
    held_shared = '0;
    for (int v = 0; v < NumVcs; v++) begin
      used_match[v] = CountW'(u_acct.used_q[v]) == held_q[v]
          && upstream_q[v] <= CountW'(VcReserve + SharedSlots);
      if (held_q[v] > CountW'(VcReserve)) begin
        held_shared = held_shared + (CountW + 4)'(held_q[v] - CountW'(VcReserve));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      drop_q <= drop;
    end
  end

  used_h: assert property (@(posedge clk_i) !rst_ni || used_match == '1);
  drop_h: assert property (@(posedge clk_i) !rst_ni || u_credit.drop_q == drop_q);
  idle_h:
  assert property (@(posedge clk_i) !rst_ni || session_q
                   || (u_credit.pending_q == '0 && upstream_q == '0));
`ifdef FV_POOL
  shared_h:
  assert property (@(posedge clk_i) !rst_ni || (CountW + 4)'(u_acct.shared_q) == held_shared);
  four_vcs_h:
  assert property (@(posedge clk_i) !rst_ni || (held_q[7:4] == '0 && upstream_q[7:4] == '0));
  upstream_range_h:
  assert property (@(posedge clk_i) !rst_ni
                   || upstream_shared <= (CountW + 4)'(SharedSlots));
`endif

endmodule
