// Ingress checker of one port: rx register, per-VC packet checks, rx session and credits.
module okr_ingress
  import okr_pkg::*;
#(
    parameter build_e Build = BuildDragonfly
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  link_flit_t               rx_flit_i,
    input  logic                     link_up_i,
    output logic                     ready_o,
    output link_credit_t             rx_credit_o,
    input  port_cfg_t                cfg_i,
    input  logic         [TimeW-1:0] now_i,
    output route_req_t               route_req_o,
    input  route_rsp_t               route_rsp_i,
    output ibuf_wr_t                 wr_o,
    output ibuf_rel_t                rel_o,
    output ibuf_disc_t               disc_o,
    input  vc_credit_t   [      1:0] free_i,
    input  logic         [      1:0] free_residue_i,
    input  logic         [ OccW-1:0] residue_count_i,
    input  logic                     ibuf_empty_i,
    input  logic                     tx_discard_busy_i,
    output logic                     rx_session_o,
    output logic                     session_start_o,
    output port_events_t             events_o,
    output err_rec_t                 err_o
);

  `include "okr_assert.svh"

  // RESET STAGE
  // The release passes one flop here, so the reset tree of the unit starts and ends inside it.
  logic rst_n;

  okr_reset_sync #(
      .Stages(1)
  ) u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned DestLowW = DetailW - VcW;
  localparam int unsigned ErrDepth = 4;
  localparam int unsigned ErrPtrW = $clog2(ErrDepth);
  localparam int unsigned ErrCountW = $clog2(ErrDepth + 1);

  typedef enum logic [1:0] {
    VcClosed  = 2'd0,
    VcOpen    = 2'd1,
    VcDiscard = 2'd2
  } vc_state_e;

  // LEGAL VCS BY ROLE
  logic [NumVcs-1:0] role_vcs;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [1:0] level;
      level = 2'(v);
      if (Build == BuildClos) begin
        role_vcs[v] = 1'b1;
      end else begin
        unique case (cfg_i.role)
          RoleTerminal: role_vcs[v] = (level == 2'd0);
          RoleLocal:    role_vcs[v] = (level != 2'd3);
          RoleGlobal:   role_vcs[v] = !level[1];
          default:      role_vcs[v] = 1'b0;
        endcase
      end
    end
  end

  // RX REGISTER
  // The destination range and the VC's legality by role are checked as the flit is
  // registered, to keep DEST_LIMIT and the role off the paths from cfg_i to the unit ports.
  // A write to either therefore applies to flits one cycle later than a CTRL write.
  // Only the destination of the incoming header is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_hdr_t rx_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rx_valid_q;
  logic rx_first_q;
  logic rx_last_q;
  logic [VcW-1:0] rx_vc_q;
  logic rx_poison_q;
  logic rx_dest_ok_q;  // dest within DEST_LIMIT
  logic rx_role_ok_q;  // VC legal by the port's role
  logic [FlitW-1:0] rx_data_q;
  logic link_up_q;

  assign rx_hdr = pkt_hdr_t'(rx_flit_i.data[HdrW-1:0]);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q   <= 1'b0;
      rx_first_q   <= 1'b0;
      rx_last_q    <= 1'b0;
      rx_vc_q      <= '0;
      rx_poison_q  <= 1'b0;
      rx_dest_ok_q <= 1'b0;
      rx_role_ok_q <= 1'b0;
      link_up_q    <= 1'b0;
    end else begin
      rx_valid_q  <= rx_flit_i.valid;
      rx_first_q  <= rx_flit_i.first;
      rx_last_q   <= rx_flit_i.last;
      rx_vc_q     <= rx_flit_i.vc;
      rx_poison_q <= rx_flit_i.poison;
      link_up_q   <= link_up_i;
      if (rx_flit_i.valid) begin
        rx_dest_ok_q <= (rx_hdr.dest <= cfg_i.dest_limit);
        rx_role_ok_q <= role_vcs[rx_flit_i.vc];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_flit_i.valid) begin
      rx_data_q <= rx_flit_i.data;
    end
  end

  // RX SESSION
  // A session starts only on a link that has been seen down since the last one ended, so a
  // link layer that is late to drop the link after a port reset cannot reopen the old session.
  logic session_q;
  logic session_now;
  logic session_start;
  logic session_end;
  logic armed_q;
  logic ready_q;
  logic ready_d;

  assign session_start = armed_q && link_up_q && ready_q && !cfg_i.port_reset;
  assign session_now = (session_q || session_start) && link_up_q && !cfg_i.port_reset;
  assign session_end = session_q && !session_now;

  // Ready rises outside a session only from the cycle after the session ends, when a tx
  // discard started by the link-down is visible. It then holds until a session or port reset,
  // because a watchdog drain that starts later discards whole packets and leaves no stub.
  // Ready never waits for the buffer, even after a port reset, because its packets may leave
  // only through this port's next session. That session advertises only the free slots.
  assign ready_d = !cfg_i.port_reset && (session_now || (!session_q && (ready_q ||
                   !tx_discard_busy_i)));

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      session_q <= 1'b0;
      armed_q   <= 1'b0;
      ready_q   <= 1'b0;
    end else begin
      session_q <= session_now;
      ready_q   <= ready_d;
      if (session_start) begin
        armed_q <= 1'b0;
      end else if (!link_up_q) begin
        armed_q <= 1'b1;
      end
    end
  end

  assign ready_o = ready_q;
  assign rx_session_o = session_q;
  assign session_start_o = session_start;

  // PER-VC STATE
  vc_state_e [NumVcs-1:0] state_q;
  vc_state_e [NumVcs-1:0] state_d;
  logic [NumVcs-1:0] framing_q;
  logic [NumVcs-1:0] framing_d;
  logic [NumVcs-1:0][LenW-1:0] flits_q;
  logic [NumVcs-1:0][LenW-1:0] flits_d;
  logic [NumVcs-1:0][TimeoutW-1:0] idle_q;
  logic [NumVcs-1:0][TimeoutW-1:0] idle_d;

  logic [NumVcs-1:0] slot_avail;
  logic [NumVcs-1:0] order_full;
  logic [NumVcs-1:0][DestLowW-1:0] open_dest;

  // FLIT CHECKS
  pkt_hdr_t hdr;
  logic active;
  logic check_ok;
  logic vc_ok;
  cause_e header_fault;
  cause_e payload_fault;

  assign hdr = pkt_hdr_t'(rx_data_q[HdrW-1:0]);
  assign active = rx_valid_q && session_now;
  assign check_ok = (hdr_check(hdr[HdrFieldsW-1:0]) == hdr.check);

  // The legal VC mask is a CTRL field, so it applies in the check cycle, as port reset does.
  assign vc_ok = rx_role_ok_q && cfg_i.legal_vcs[rx_vc_q];

  always_comb begin
    if (rx_poison_q) begin
      header_fault = CausePoison;
    end else if (!check_ok) begin
      header_fault = CauseHdrCheck;
    end else if (!vc_ok) begin
      header_fault = CauseBadVc;
    end else if (!rx_dest_ok_q) begin
      header_fault = CauseDestRange;
    end else if (!slot_avail[rx_vc_q] || order_full[rx_vc_q]) begin
      header_fault = CauseOverrun;
    end else begin
      header_fault = CauseNone;
    end

    if (flits_q[rx_vc_q] == LenW'(MaxPktFlits)) begin
      payload_fault = CauseOverlength;
    end else if (rx_poison_q) begin
      payload_fault = CausePoison;
    end else if (!slot_avail[rx_vc_q]) begin
      payload_fault = CauseOverrun;
    end else begin
      payload_fault = CauseNone;
    end
  end

  // FLIT CLASSIFICATION
  logic write;
  logic truncate;
  logic flit_kill;
  cause_e flit_fault;
  logic [DestLowW-1:0] flit_dest;
  vc_state_e flit_state;
  logic flit_framing;
  logic [LenW-1:0] flit_count;

  always_comb begin
    write = 1'b0;
    truncate = 1'b0;
    flit_kill = 1'b0;
    flit_fault = CauseNone;
    flit_dest = '0;
    flit_state = state_q[rx_vc_q];
    flit_framing = framing_q[rx_vc_q];
    flit_count = flits_q[rx_vc_q];

    if (active && rx_first_q) begin
      truncate = (state_q[rx_vc_q] == VcOpen);
      flit_framing = 1'b0;
      flit_fault = header_fault;
      flit_dest = hdr.dest[DestLowW-1:0];
      flit_count = LenW'(1);
      if (header_fault == CauseNone) begin
        write = 1'b1;
        flit_state = rx_last_q ? VcClosed : VcOpen;
      end else begin
        flit_state = rx_last_q ? VcClosed : VcDiscard;
      end
    end else if (active) begin
      unique case (state_q[rx_vc_q])
        VcOpen: begin
          flit_fault = payload_fault;
          flit_dest  = open_dest[rx_vc_q];
          if (payload_fault == CauseNone) begin
            write = 1'b1;
            flit_count = flits_q[rx_vc_q] + LenW'(1);
            flit_state = rx_last_q ? VcClosed : VcOpen;
          end else begin
            flit_kill  = 1'b1;
            flit_state = rx_last_q ? VcClosed : VcDiscard;
          end
        end
        VcDiscard: begin
          if (rx_last_q) begin
            flit_state = VcClosed;
          end
        end
        default: begin
          if (!framing_q[rx_vc_q]) begin
            flit_fault = CauseFraming;
          end
          flit_framing = 1'b1;
        end
      endcase
    end
  end

  // OPEN-PACKET TIMEOUT
  logic [NumVcs-1:0] flit_on;
  logic [NumVcs-1:0] expire;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [TimeoutW-1:0] idle_inc;
      flit_on[v] = active && (rx_vc_q == VcW'(v));
      idle_inc = (idle_q[v] == '1) ? idle_q[v] : idle_q[v] + TimeoutW'(1);
      expire[v] = session_now && (state_q[v] == VcOpen) && !flit_on[v] &&
                  (cfg_i.open_timeout != '0) && (idle_inc >= cfg_i.open_timeout);
      idle_d[v] = (flit_on[v] || state_q[v] != VcOpen) ? '0 : idle_inc;
    end
  end

  // STATE UPDATE
  logic   [NumVcs-1:0] kill;
  cause_e [NumVcs-1:0] kill_cause;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      state_d[v] = state_q[v];
      framing_d[v] = framing_q[v];
      flits_d[v] = flits_q[v];
      kill[v] = 1'b0;
      kill_cause[v] = CauseNone;

      if (session_end) begin
        kill[v] = (state_q[v] == VcOpen);
        kill_cause[v] = CauseLinkDown;
      end else if (expire[v]) begin
        kill[v] = 1'b1;
        kill_cause[v] = CauseTruncation;
        state_d[v] = VcDiscard;
      end else if (flit_on[v]) begin
        kill[v] = truncate || flit_kill;
        kill_cause[v] = truncate ? CauseTruncation : CauseNone;
        state_d[v] = flit_state;
        framing_d[v] = flit_framing;
        flits_d[v] = flit_count;
      end

      if (!session_now) begin
        state_d[v]   = VcClosed;
        framing_d[v] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= {NumVcs{VcClosed}};
      framing_q <= '0;
      flits_q   <= '0;
      idle_q    <= '0;
    end else begin
      state_q   <= state_d;
      framing_q <= framing_d;
      flits_q   <= flits_d;
      idle_q    <= idle_d;
    end
  end

  // BUFFER WRITE AND ROUTE REQUEST
  always_comb begin
    wr_o = '0;
    wr_o.valid = write;
    wr_o.vc = rx_vc_q;
    wr_o.first = rx_first_q;
    wr_o.last = rx_last_q;
    wr_o.data = rx_data_q;

    route_req_o = '0;
    route_req_o.valid = write && rx_first_q;
    route_req_o.in_vc = rx_vc_q;
    route_req_o.hdr = hdr;
  end

  // PACKET ORDER AND DECISIONS
  err_rec_t disc_rec;

  okr_rx_order #(
      .DestLowW(DestLowW)
  ) u_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .acc_i        (write),
      .acc_vc_i     (rx_vc_q),
      .acc_first_i  (rx_first_q),
      .acc_last_i   (rx_last_q),
      .acc_arrival_i(now_i),
      .acc_dest_i   (hdr.dest[DestLowW-1:0]),
      .kill_i       (kill),
      .kill_cause_i (kill_cause),
      .force_i      (active && rx_first_q),
      .force_vc_i   (rx_vc_q),
      .truncate_i   (truncate),
      .route_rsp_i  (route_rsp_i),
      .rel_o        (rel_o),
      .disc_o       (disc_o),
      .disc_rec_o   (disc_rec),
      .full_o       (order_full),
      .open_dest_o  (open_dest)
  );

  // ACCOUNTING AND CREDITS
  logic acct_empty;
  vc_credit_t drop_credit;

  link_credit_t pay;

  okr_rx_acct u_acct (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .session_i     (session_now),
      .start_i       (session_start),
      .wr_valid_i    (write),
      .wr_vc_i       (rx_vc_q),
      .free_i        (free_i),
      .free_residue_i(free_residue_i),
      .pay_i         (pay),
      .slot_avail_o  (slot_avail),
      .empty_o       (acct_empty)
  );

  assign drop_credit.valid = active && !write && slot_avail[rx_vc_q];
  assign drop_credit.vc = rx_vc_q;

  okr_rx_credit u_credit (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .session_i      (session_now),
      .start_i        (session_start),
      .drop_i         (drop_credit),
      .free_i         (free_i),
      .free_residue_i (free_residue_i),
      .residue_count_i(residue_count_i),
      .pay_o          (pay),
      .credit_o       (rx_credit_o)
  );

  // EVENTS
  err_rec_t flit_rec;
  port_events_t events_d;
  port_events_t events_q;

  always_comb begin
    flit_rec = '0;
    flit_rec.valid = active && (flit_fault != CauseNone);
    flit_rec.cause = flit_fault;
    flit_rec.detail = {rx_vc_q, flit_dest};

    events_d = '0;
    for (int c = int'(CauseHdrCheck); c <= int'(CauseBadTurn); c++) begin
      events_d.cause[c] = cnt_inc_t'(disc_rec.valid && disc_rec.cause == cause_e'(c)) +
                          cnt_inc_t'(flit_rec.valid && flit_rec.cause == cause_e'(c));
    end
    events_d.rx_pkt  = rel_o.valid;
    events_d.rx_flit = active;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= events_d;
    end
  end

  assign events_o = events_q;

  // ERROR RECORDS
  // At most two faults are counted in one cycle, one with a discard and one on the rx flit.
  // A short queue spreads their records over later cycles. The queue pops every cycle, so a
  // discard record always finds room, and a flit record that finds none is reported as lost.
  err_rec_t err_mem_q[ErrDepth];
  logic [ErrPtrW-1:0] err_wr_q;
  logic [ErrPtrW-1:0] err_rd_q;
  logic [ErrCountW-1:0] err_count_q;
  logic [ErrCountW-1:0] err_room;
  logic push_disc_rec;
  logic push_flit_rec;
  logic err_pop;
  err_rec_t err_q;

  assign err_pop = (err_count_q != '0);
  assign err_room = ErrCountW'(ErrDepth) - err_count_q + ErrCountW'(err_pop);
  assign push_disc_rec = disc_rec.valid && (err_room != '0);
  assign push_flit_rec = flit_rec.valid && (err_room > ErrCountW'(push_disc_rec));

  always_ff @(posedge clk_i) begin
    if (push_disc_rec) begin
      err_mem_q[err_wr_q] <= disc_rec;
    end
    if (push_flit_rec) begin
      err_mem_q[err_wr_q+ErrPtrW'(push_disc_rec)] <= flit_rec;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      err_wr_q    <= '0;
      err_rd_q    <= '0;
      err_count_q <= '0;
      err_q       <= '0;
    end else begin
      err_wr_q <= err_wr_q + ErrPtrW'(push_disc_rec) + ErrPtrW'(push_flit_rec);
      err_rd_q <= err_rd_q + ErrPtrW'(err_pop);
      err_count_q <= err_count_q + ErrCountW'(push_disc_rec) + ErrCountW'(push_flit_rec) -
                     ErrCountW'(err_pop);
      err_q <= err_pop ? err_mem_q[err_rd_q] : '0;
      err_q.lost <= UnitLostW'(flit_rec.valid && !push_flit_rec);
    end
  end

  assign err_o = err_q;

  // UNUSED CONFIGURATION
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.ds_reserve, cfg_i.ds_shared, cfg_i.wdog_timeout, cfg_i.leak_timeout,
                        cfg_i.drain_clear};

  // ASSERTIONS
`ifndef OKR_NO_ASSERT
  // Empty buffer and every owed credit paid, so the counts have nothing left to hold.
  logic settled;
  assign settled = session_now && ibuf_empty_i && u_credit.owed_q == '0;

  // CREDIT CONSERVATION
  // The upstream's count of a VC as seen at the pins: the advertisement at the start, one
  // more for every flit that found a slot and one less for every credit returned. In a
  // session it must equal the accounting's count, less its frees not yet applied, plus the
  // credits still on their way back.
  localparam int unsigned UpW = 10;

  logic [NumVcs-1:0][UpW-1:0] upstream_q;
  logic [NumVcs-1:0][UpW-1:0] returning;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NumVcs; v++) begin
        upstream_q[v] <= UpW'(VcReserve) + ((v == 0) ? UpW'(SharedSlots) : '0);
      end
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (!session_now) begin
          upstream_q[v] <= UpW'(VcReserve) + ((v == 0) ? UpW'(SharedSlots) : '0);
        end else begin
          upstream_q[v] <= upstream_q[v]
              + UpW'(active && slot_avail[rx_vc_q] && rx_vc_q == VcW'(v))
              - ((rx_credit_o.valid && rx_credit_o.vc == VcW'(v)) ? UpW'(rx_credit_o.count) : '0);
        end
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      returning[v] = UpW'(u_acct.used_q[v])
          - UpW'(u_acct.free_q[0].valid && u_acct.free_q[0].vc == VcW'(v))
          - UpW'(u_acct.free_q[1].valid && u_acct.free_q[1].vc == VcW'(v))
          + UpW'(u_credit.pending_q[v])
          + UpW'(u_credit.drop_q.valid && u_credit.drop_q.vc == VcW'(v))
          + ((rx_credit_o.valid && rx_credit_o.vc == VcW'(v)) ? UpW'(rx_credit_o.count) : '0);
    end
  end

  // RESIDUE KEPT FROM THE UPSTREAM
  // The upstream counts every residue slot as used until it is freed, also in a session
  // that starts right after a port reset with the buffer still full.
  logic [UpW+2:0] upstream_total;

  always_comb begin
    upstream_total = '0;
    for (int v = 0; v < NumVcs; v++) begin
      upstream_total = upstream_total + (UpW + 3)'(upstream_q[v]);
    end
  end
`endif

  for (genvar v = 0; v < NumVcs; v++) begin : g_conservation
    `OKR_ASSERT(credit_conserved_a, session_q && session_now |-> upstream_q[v] == returning[v])
  end
  `OKR_ASSERT(residue_not_advertised_a,
              session_q && session_now |-> upstream_total >= (UpW + 3)'(residue_count_i))

  `OKR_ASSERT(write_in_session_a, wr_o.valid |-> session_now)
  `OKR_ASSERT(no_credit_outside_session_a, rx_credit_o.valid |-> rx_session_o)
  `OKR_ASSERT(route_req_on_header_a, route_req_o.valid |-> wr_o.valid && wr_o.first)
  `OKR_ASSERT(disc_rec_kept_a, disc_rec.valid |-> push_disc_rec)
  `OKR_ASSERT(ready_not_in_port_reset_a, ready_o |-> !$past(cfg_i.port_reset))
  `OKR_ASSERT(ready_holds_a, ready_q && !session_q && !cfg_i.port_reset |=> ready_q)
  `OKR_ASSERT(ready_rise_a, !ready_q && ready_d && !session_now |-> !tx_discard_busy_i)
  `OKR_ASSERT(ready_bound_a, !cfg_i.port_reset && !session_q && !tx_discard_busy_i |=> ready_q)
  `OKR_ASSERT(ready_low_after_session_a, session_end |=> !ready_q)
  `OKR_ASSERT(nothing_free_at_start_a, session_start |-> slot_avail == '0)
  `OKR_ASSERT(counts_idle_a, settled && $past(settled) |-> acct_empty)
  `OKR_ASSERT_KNOWN(ready_known_a, ready_o)
  `OKR_ASSERT_KNOWN(credit_valid_known_a, rx_credit_o.valid)
  `OKR_ASSERT_KNOWN(wr_valid_known_a, wr_o.valid)
  `OKR_ASSERT_KNOWN(rel_valid_known_a, rel_o.valid)
  `OKR_ASSERT_KNOWN(disc_valid_known_a, disc_o.valid)

endmodule
