// Column buffers and output port of one tile.
module okr_output #(
    parameter okr_pkg::build_e Build = okr_pkg::BuildDragonfly,
    parameter int unsigned NumRows = 8
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  okr_pkg::int_flit_t    [okr_pkg::MaxRows-1:0] col_i,              // raw
    output okr_pkg::vc_credit_t   [okr_pkg::MaxRows-1:0] col_credit_o,
    output okr_pkg::link_flit_t                          tx_flit_o,
    input  okr_pkg::link_credit_t                        tx_credit_i,        // raw
    input  logic                                         link_up_i,          // raw
    input  okr_pkg::port_cfg_t                           cfg_i,
    input  okr_pkg::glob_cfg_t                           gcfg_i,
    output logic                  [   okr_pkg::OccW-1:0] credits_used_o,
    output logic                  [                 9:0] col_occupancy_o,
    output logic                                         tx_session_o,
    output logic                                         tx_discard_busy_o,
    output logic                  [ okr_pkg::NumVcs-1:0] drain_o,
    output okr_pkg::port_events_t                        events_o,
    output okr_pkg::err_rec_t                            err_o
);

  import okr_pkg::*;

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

  localparam int unsigned AvailW = OccW + 1;
  localparam int unsigned RowIdxW = (NumRows > 1) ? $clog2(NumRows) : 1;
  localparam int unsigned BufOccW = SwBufIdxW + 1;
  localparam int unsigned RamW = FlitW + 2;

  // LINK SESSION
  // Credits reload in the cycle link_up is first seen, and packets start from the next.
  // Port reset ends the session, and the next one starts only on a link that has been seen
  // down since, so a link layer that is late to drop the link after a port reset cannot
  // reopen the old session with its old credits.
  logic link_up_q;
  logic session_q;
  logic session_d;
  logic armed_q;
  logic link_rise;
  logic link_fall;
  logic active;
  logic port_reset;

  assign port_reset = cfg_i.port_reset;
  assign link_rise  = armed_q && link_up_q && !session_q && !port_reset;
  assign session_d  = (session_q || link_rise) && link_up_q && !port_reset;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
      session_q <= 1'b0;
      armed_q   <= 1'b0;
    end else begin
      link_up_q <= link_up_i;
      session_q <= session_d;
      if (link_rise) begin
        armed_q <= 1'b0;
      end else if (!link_up_q) begin
        armed_q <= 1'b1;
      end
    end
  end

  assign link_fall    = !link_up_q && session_q;
  assign active       = link_up_q && session_q && !port_reset;
  assign tx_session_o = session_q;

  // COLUMN BUFFERS
  logic [NumRows-1:0][ NumVcs-1:0]           start_vis;
  logic [NumRows-1:0][ NumVcs-1:0][LenW-1:0] start_len;
  logic [NumRows-1:0][ NumVcs-1:0]           claim;
  logic [NumRows-1:0][ NumVcs-1:0]           flit_rdy;
  logic [NumRows-1:0][ NumVcs-1:0]           drain_rdy;
  logic [NumRows-1:0][ NumVcs-1:0]           buf_waiting;
  logic [NumRows-1:0]                        drain_start;
  logic [ NumVcs-1:0]                        drain_en;
  logic [NumRows-1:0]                        rd_valid;
  logic [NumRows-1:0][    VcW-1:0]           rd_vc;
  logic [NumRows-1:0][   RamW-1:0]           rd_data;
  logic [NumRows-1:0][BufOccW-1:0]           buf_occupancy;

  for (genvar r = 0; r < NumRows; r++) begin : gen_col_buf
    okr_col_buf u_col_buf (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .col_i        (col_i[r]),
        .col_credit_o (col_credit_o[r]),
        .start_vis_o  (start_vis[r]),
        .start_len_o  (start_len[r]),
        .claim_i      (claim[r]),
        .flit_rdy_o   (flit_rdy[r]),
        .drain_i      (drain_en),
        .drain_rdy_o  (drain_rdy[r]),
        .drain_start_o(drain_start[r]),
        .waiting_o    (buf_waiting[r]),
        .rd_valid_i   (rd_valid[r]),
        .rd_vc_i      (rd_vc[r]),
        .rd_data_o    (rd_data[r]),
        .occupancy_o  (buf_occupancy[r])
    );
  end

  if (NumRows < MaxRows) begin : gen_unused_rows
    logic unused_rows;
    assign unused_rows = ^col_i[MaxRows-1:NumRows];
    assign col_credit_o[MaxRows-1:NumRows] = '0;
  end

  // OUTPUT VC ALLOCATION
  logic [NumVcs-1:0]                        alloc_req;
  logic [NumVcs-1:0][   LenW-1:0]           alloc_len;
  logic [NumVcs-1:0]                        alloc_grant;
  logic [NumVcs-1:0]                        start_want;
  logic [NumVcs-1:0]                        start_short;
  logic [NumVcs-1:0]                        start_fit;
  logic [NumVcs-1:0]                        start_blocked;
  logic [NumVcs-1:0]                        shared_ok;
  logic [NumVcs-1:0]                        start_req;
  logic [NumVcs-1:0][   LenW-1:0]           start_req_len;
  logic [NumVcs-1:0]                        start_grant;
  logic                                     start_valid;
  logic [NumVcs-1:0][ AvailW-1:0]           avail;
  logic [NumVcs-1:0][ AvailW-1:0]           reserve;
  logic                                     tx_hold;
  logic                                     tx_room;
  logic [NumVcs-1:0]                        tx_held;
  logic [NumVcs-1:0]                        hdr_queued;
  logic [NumVcs-1:0]                        tx_kill;
  logic [NumVcs-1:0]                        vc_link_req;
  logic [NumVcs-1:0]                        link_req;
  logic [NumVcs-1:0]                        disc_req;
  logic [NumVcs-1:0][RowIdxW-1:0]           vc_row;
  logic [NumVcs-1:0]                        vc_first;
  logic [NumVcs-1:0]                        vc_last;
  logic [NumVcs-1:0][   LenW-1:0]           vc_left;
  logic [NumVcs-1:0]                        link_grant;
  logic [NumVcs-1:0]                        disc_grant;
  logic [NumVcs-1:0]                        vc_idle;
  logic [NumVcs-1:0]                        vc_owned;
  logic [NumVcs-1:0]                        vc_reset_disc;
  logic [NumVcs-1:0]                        cnt_port_reset;
  logic [NumVcs-1:0]                        cnt_drain;
  logic [NumVcs-1:0]                        drain_q;
  logic [NumVcs-1:0][NumRows-1:0]           vc_start_vis;
  logic [NumVcs-1:0][NumRows-1:0][LenW-1:0] vc_start_len;
  logic [NumVcs-1:0][NumRows-1:0]           vc_flit_rdy;
  logic [NumVcs-1:0][NumRows-1:0]           vc_claim;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      for (int r = 0; r < NumRows; r++) begin
        vc_start_vis[v][r] = start_vis[r][v];
        vc_start_len[v][r] = start_len[r][v];
        vc_flit_rdy[v][r]  = flit_rdy[r][v];
        claim[r][v]        = vc_claim[v][r];
      end
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : gen_vc_alloc
    okr_out_vc_alloc #(
        .NumRows(NumRows),
        .AvailW (AvailW)
    ) u_vc_alloc (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .start_vis_i     (vc_start_vis[v]),
        .start_len_i     (vc_start_len[v]),
        .flit_rdy_i      (vc_flit_rdy[v]),
        .claim_o         (vc_claim[v]),
        .active_i        (active),
        .link_fall_i     (link_fall),
        .port_reset_i    (port_reset),
        .drain_i         (drain_q[v]),
        .hold_i          (tx_hold),
        .hdr_queued_i    (hdr_queued[v]),
        .kill_i          (tx_kill[v]),
        .avail_i         (avail[v]),
        .reserve_i       (reserve[v]),
        .shared_ok_i     (shared_ok[v]),
        .start_want_o    (start_want[v]),
        .start_short_o   (start_short[v]),
        .start_fit_o     (start_fit[v]),
        .start_blocked_o (start_blocked[v]),
        .start_req_o     (alloc_req[v]),
        .start_len_o     (alloc_len[v]),
        .start_grant_i   (alloc_grant[v]),
        .link_req_o      (vc_link_req[v]),
        .disc_req_o      (disc_req[v]),
        .row_o           (vc_row[v]),
        .first_o         (vc_first[v]),
        .last_o          (vc_last[v]),
        .left_o          (vc_left[v]),
        .link_grant_i    (link_grant[v]),
        .disc_grant_i    (disc_grant[v]),
        .idle_o          (vc_idle[v]),
        .owned_o         (vc_owned[v]),
        .reset_disc_o    (vc_reset_disc[v]),
        .port_reset_cnt_o(cnt_port_reset[v]),
        .drain_cnt_o     (cnt_drain[v])
    );
  end

  // SHARED POOL WAITER
  // A start that does not fit is made the waiter, round robin among such starts. Until it
  // starts, every other VC starts only within its own reserve, so the shared pool fills
  // for the waiter and a long packet cannot be starved by short ones on other VCs.
  logic              waiter_valid_q;
  logic [   VcW-1:0] waiter_vc_q;
  logic [NumVcs-1:0] waiter_pick;
  logic              waiter_pick_valid;
  logic [   VcW-1:0] waiter_pick_vc;

  okr_rr_arb #(
      .N(NumVcs)
  ) u_waiter_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (start_short),
      .advance_i(!waiter_valid_q),
      .grant_o  (waiter_pick),
      .valid_o  (waiter_pick_valid)
  );

  always_comb begin
    waiter_pick_vc = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (waiter_pick[v]) begin
        waiter_pick_vc = VcW'(v);
      end
      shared_ok[v] = !waiter_valid_q || (waiter_vc_q == VcW'(v));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      waiter_valid_q <= 1'b0;
      waiter_vc_q    <= '0;
    end else if (waiter_valid_q) begin
      if (!start_want[waiter_vc_q] || start_grant[waiter_vc_q]) begin
        waiter_valid_q <= 1'b0;
      end
    end else if (waiter_pick_valid) begin
      waiter_valid_q <= 1'b1;
      waiter_vc_q    <= waiter_pick_vc;
    end
  end

  // PACKET START
  // One start per cycle, so no two VCs are granted against the same shared credits. A
  // packet the tx queue holds from the previous session starts again here. The queue
  // holds no allocator start meanwhile, so the two never ask for the same VC.
  logic            replay_req;
  logic [ VcW-1:0] replay_vc;
  logic [LenW-1:0] replay_len;
  logic            replay_grant;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      if (replay_req && (replay_vc == VcW'(v))) begin
        start_req[v]     = AvailW'(replay_len) <= avail[v];
        start_req_len[v] = replay_len;
      end else begin
        start_req[v]     = alloc_req[v];
        start_req_len[v] = alloc_len[v];
      end
    end
    alloc_grant  = start_grant & alloc_req;
    replay_grant = replay_req && start_grant[replay_vc];
  end

  okr_rr_arb #(
      .N(NumVcs)
  ) u_start_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (start_req),
      .advance_i(1'b1),
      .grant_o  (start_grant),
      .valid_o  (start_valid)
  );

  // DOWNSTREAM CREDITS
  logic [NumVcs-1:0] taken;
  logic [NumVcs-1:0] returned;
  logic              excess;

  okr_tx_credit #(
      .AvailW(AvailW)
  ) u_tx_credit (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .tx_credit_i   (tx_credit_i),
      .accept_i      (link_up_q && session_q),
      .reload_i      (link_rise),
      .start_grant_i (start_grant),
      .start_len_i   (start_req_len),
      .ds_reserve_i  (cfg_i.ds_reserve),
      .ds_shared_i   (cfg_i.ds_shared),
      .avail_o       (avail),
      .reserve_o     (reserve),
      .taken_o       (taken),
      .returned_o    (returned),
      .credits_used_o(credits_used_o),
      .excess_o      (excess),
      .err_o         (err_o)
  );

  // WATCHDOG AND DRAIN
  // In a session a VC waits on the downstream only for its flits in flight and for a start
  // that its credits do not cover. Waits for the link, the start arbiter, the shared-pool
  // waiter or a packet kept from the last session come from the port and run no timer.
  // Outside a session every packet waiting runs the timer.
  logic [    NumVcs-1:0] vc_wait;
  logic                  sent;
  logic [    NumVcs-1:0] sent_vc;
  logic [CreditCntW-1:0] return_count_q;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      if (active) begin
        vc_wait[v] = start_blocked[v] ||
            (replay_req && (replay_vc == VcW'(v)) && (AvailW'(replay_len) > avail[v]));
      end else begin
        vc_wait[v] = taken[v] || vc_owned[v] || tx_held[v];
        for (int r = 0; r < NumRows; r++) begin
          vc_wait[v] |= buf_waiting[r][v];
        end
      end
      sent_vc[v] = sent && (tx_flit_o.vc == VcW'(v));
    end
  end

  // Count of the return that the credit unit shows in returned, a cycle after the pins
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      return_count_q <= '0;
    end else begin
      return_count_q <= tx_credit_i.count;
    end
  end

  okr_tx_wdog u_tx_wdog (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .timeout_i     (cfg_i.wdog_timeout),
      .restart_i     (link_rise || port_reset),
      .clear_i       (cfg_i.drain_clear),
      .wait_i        (vc_wait),
      .sent_i        (sent_vc),
      .returned_i    (returned),
      .return_count_i(return_count_q),
      .taken_i       (taken),
      .drain_o       (drain_q)
  );

  // Column buffers drain a VC in parallel only once its allocator holds no packet.
  assign drain_en = drain_q & vc_idle;
  assign drain_o  = drain_q;

  // LINK ARBITRATION
  // A read is issued only while the tx queue has room for every flit in flight.
  logic               link_valid;
  logic [    VcW-1:0] link_vc;
  logic [RowIdxW-1:0] link_row;
  logic               link_first;
  logic               link_last;
  logic [   LenW-1:0] link_len;

  // A discard that a link read kept off its column buffer takes that buffer in the next
  // cycle. Otherwise a VC streaming from one column buffer could hold off its discards
  // for as long as it streams. The arbiter sees the VCs of that buffer as masked rather
  // than as not asking, and grants nothing when it picks one of them.
  logic [NumRows-1:0] disc_turn_q;
  logic [ NumVcs-1:0] row_taken;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      row_taken[v] = disc_turn_q[vc_row[v]];
    end
  end

  assign link_req = vc_link_req & {NumVcs{tx_room && !tx_hold}};

  okr_link_arb #(
      .Build(Build)
  ) u_link_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .req_i   (link_req),
      .mask_i  (row_taken),
      .weight_i(gcfg_i.clos_weight),
      .grant_o (link_grant),
      .valid_o (link_valid)
  );

  always_comb begin
    link_vc    = '0;
    link_row   = '0;
    link_first = 1'b0;
    link_last  = 1'b0;
    link_len   = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (link_grant[v]) begin
        link_vc    = VcW'(v);
        link_row   = vc_row[v];
        link_first = vc_first[v];
        link_last  = vc_last[v];
        link_len   = vc_left[v];
      end
    end
  end

  // DISCARD READS
  // Each row reads one flit per cycle. The link read has the row first, and a discard
  // there waits a cycle, then has the row.
  logic [NumRows-1:0][NumVcs-1:0] row_disc_req;
  logic [NumRows-1:0][NumVcs-1:0] row_disc_pick;
  logic [NumRows-1:0]             row_disc_any;
  logic [NumRows-1:0]             row_link;
  logic [NumRows-1:0]             row_disc_take;
  logic [NumRows-1:0][   VcW-1:0] row_disc_vc;

  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      row_link[r] = link_valid && (link_row == RowIdxW'(r));
      for (int v = 0; v < NumVcs; v++) begin
        row_disc_req[r][v] = drain_rdy[r][v] || (disc_req[v] && (vc_row[v] == RowIdxW'(r)));
      end
    end
  end

  for (genvar r = 0; r < NumRows; r++) begin : gen_disc_arb
    okr_rr_arb #(
        .N(NumVcs)
    ) u_disc_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .req_i    (row_disc_req[r]),
        .advance_i(!row_link[r]),
        .grant_o  (row_disc_pick[r]),
        .valid_o  (row_disc_any[r])
    );
  end

  always_comb begin
    disc_grant = '0;
    for (int r = 0; r < NumRows; r++) begin
      row_disc_take[r] = row_disc_any[r] && !row_link[r];
      row_disc_vc[r]   = '0;
      for (int v = 0; v < NumVcs; v++) begin
        if (row_disc_pick[r][v]) begin
          row_disc_vc[r] = VcW'(v);
        end
      end
      rd_valid[r] = row_link[r] || row_disc_take[r];
      rd_vc[r]    = row_link[r] ? link_vc : row_disc_vc[r];
    end
    for (int v = 0; v < NumVcs; v++) begin
      disc_grant[v] = disc_req[v] && row_disc_take[vc_row[v]] && row_disc_pick[vc_row[v]][v];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      disc_turn_q <= '0;
    end else begin
      disc_turn_q <= row_disc_any & row_link;
    end
  end

  // TX PIPELINE
  // The grant reads the column buffer, the data is muxed the next cycle and goes to the tx
  // queue, whose head is the output register. A read is live only if link_up_i was high
  // in the cycle of the grant. A flit counts as sent only in a cycle with tx valid and
  // link_up_i both high.
  logic               rd_valid_q;
  logic               rd_live_q;
  logic [    VcW-1:0] rd_vc_q;
  logic [RowIdxW-1:0] rd_row_q;
  logic               rd_first_q;
  logic               rd_last_q;
  logic [   LenW-1:0] rd_len_q;
  logic [   RamW-1:0] rd_entry;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_live_q  <= 1'b0;
      rd_vc_q    <= '0;
      rd_row_q   <= '0;
      rd_first_q <= 1'b0;
      rd_last_q  <= 1'b0;
      rd_len_q   <= '0;
    end else begin
      rd_valid_q <= link_valid;
      rd_live_q  <= link_valid && link_up_i;
      rd_vc_q    <= link_vc;
      rd_row_q   <= link_row;
      rd_first_q <= link_first;
      rd_last_q  <= link_last;
      rd_len_q   <= link_len;
    end
  end

  assign rd_entry = rd_data[rd_row_q];

  // TX QUEUE
  logic         sent_last;
  logic [VcW:0] cut_link_down;
  logic [VcW:0] cut_port_reset;
  logic         drop_drain;
  logic         drop_port_reset;
  logic         queue_busy;

  okr_tx_queue u_tx_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .push_i           (rd_valid_q),
      .push_live_i      (rd_live_q),
      .push_vc_i        (rd_vc_q),
      .push_first_i     (rd_first_q),
      .push_last_i      (rd_last_q),
      .push_len_i       (rd_len_q),
      .push_data_i      (rd_entry[FlitW-1:0]),
      .link_up_i        (link_up_i),
      .port_reset_i     (port_reset),
      .active_i         (active),
      .drain_i          (drain_q),
      .replay_req_o     (replay_req),
      .replay_vc_o      (replay_vc),
      .replay_len_o     (replay_len),
      .replay_grant_i   (replay_grant),
      .room_o           (tx_room),
      .hold_o           (tx_hold),
      .held_o           (tx_held),
      .hdr_queued_o     (hdr_queued),
      .kill_o           (tx_kill),
      .tx_flit_o        (tx_flit_o),
      .sent_o           (sent),
      .sent_last_o      (sent_last),
      .cut_link_down_o  (cut_link_down),
      .cut_port_reset_o (cut_port_reset),
      .drop_drain_o     (drop_drain),
      .drop_port_reset_o(drop_port_reset),
      .busy_o           (queue_busy)
  );

  // EVENTS
  localparam int unsigned CntW = $bits(cnt_inc_t);

  logic [CntW-1:0] drain_sum;
  logic [CntW-1:0] port_reset_sum;

  always_comb begin
    drain_sum = CntW'($countones(cnt_drain)) + CntW'(drop_drain);
    for (int r = 0; r < NumRows; r++) begin
      drain_sum = drain_sum + CntW'(drain_start[r]);
    end
    port_reset_sum = CntW'($countones(cnt_port_reset)) + CntW'(cut_port_reset) +
        CntW'(drop_port_reset);
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      events_o <= '0;
    end else begin
      events_o                          <= '0;
      events_o.cause[CauseExcessCredit] <= CntW'(excess);
      events_o.cause[CauseDrain]        <= drain_sum;
      events_o.cause[CauseTxLinkDown]   <= CntW'(cut_link_down);
      events_o.cause[CauseTxPortReset]  <= port_reset_sum;
      events_o.tx_flit                  <= sent;
      events_o.tx_pkt                   <= sent_last;
    end
  end

  // STATUS
  logic [9:0] occupancy_sum;

  always_comb begin
    occupancy_sum = '0;
    for (int r = 0; r < NumRows; r++) begin
      occupancy_sum = occupancy_sum + 10'(buf_occupancy[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      col_occupancy_o <= '0;
    end else begin
      col_occupancy_o <= occupancy_sum;
    end
  end

  // Only discards begun in port reset hold ready_o. Drain and link-down discards are left
  // out, because packets for the port keep arriving while its link is down, and a busy
  // flag that rose again after ready_o would race the link layer's link-up.
  assign tx_discard_busy_o = (|vc_reset_disc) || queue_busy;

  // Only the pool sizes, the timeout, port reset and drain clear are used here.
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.role, cfg_i.legal_vcs, cfg_i.dest_limit, cfg_i.open_timeout,
                        cfg_i.leak_timeout, gcfg_i.table_bank, gcfg_i.adaptive_en,
                        gcfg_i.term_bits, gcfg_i.switch_bits, gcfg_i.my_group,
                        gcfg_i.my_switch, gcfg_i.clos_level, gcfg_i.cong_thresh,
                        gcfg_i.df_bias, gcfg_i.inject_mask, gcfg_i.roles};

  // ASSERTIONS
`ifndef OKR_NO_ASSERT
  logic [AvailW-1:0] grant_len;
  logic [AvailW-1:0] grant_reserve;

  always_comb begin
    grant_len     = '0;
    grant_reserve = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (start_grant[v]) begin
        grant_len     = AvailW'(start_req_len[v]);
        grant_reserve = reserve[v];
      end
    end
  end

  `OKR_ASSERT(
      waiter_pool_a,
      waiter_valid_q && (|start_grant) && !start_grant[waiter_vc_q] |-> grant_len <= grant_reserve)

  // A VC whose packet fits while a kept packet waits is held by the port and never drains.
  logic [NumVcs-1:0] port_held;

  assign port_held = start_fit & ~vc_wait;

  `OKR_ASSERT(kept_no_drain_a, replay_req |=> (drain_q & ~$past(drain_q) & $past(port_held)) == '0)
`endif

  `OKR_ASSERT(reset_ends_session_a, port_reset |=> !tx_session_o)
  `OKR_ASSERT(session_rise_a, $rose(tx_session_o) |-> $past(link_rise))
  `OKR_ASSERT(one_start_a, $onehot0(start_grant))
  `OKR_ASSERT(start_active_a, start_valid |-> active)
  `OKR_ASSERT(link_active_a, link_valid |-> active)
  `OKR_ASSERT(poison_low_a, !tx_flit_o.poison)
  `OKR_ASSERT(drain_count_a, ($countones(cnt_drain) + $countones(drain_start)
              + 32'(drop_drain)) <= 15)
  `OKR_ASSERT(tx_marks_a,
              rd_valid_q |-> (rd_entry[FlitW+1] == rd_first_q) && (rd_entry[FlitW] == rd_last_q))
  `OKR_ASSERT(tx_past_link_up_a, tx_flit_o.valid |-> $past(link_up_i))
  `OKR_ASSERT(tx_link_fall_a, $fell(link_up_i) |=> !tx_flit_o.valid)
  `OKR_ASSERT(tx_sent_a, sent == (tx_flit_o.valid && link_up_i))
  `OKR_ASSERT(replay_alone_a, replay_req |-> alloc_req == '0)
  `OKR_ASSERT_KNOWN(tx_valid_known_a, tx_flit_o.valid)

  `OKR_COVER(waiter_c, waiter_valid_q)
  `OKR_COVER(waiter_blocks_c, |(start_want & ~start_short & ~alloc_req))

`ifndef OKR_NO_ASSERT
  // A link that stayed up through a port reset which ended its session is stale until it
  // is seen low, and no session starts on it.
  logic stale_link_q;
  logic reset_ended_q;  // the last session ended by port reset on a link still up

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stale_link_q  <= 1'b0;
      reset_ended_q <= 1'b0;
    end else begin
      if (!link_up_q) begin
        stale_link_q <= 1'b0;
      end else if (session_q && port_reset) begin
        stale_link_q <= 1'b1;
      end
      if (link_rise) begin
        reset_ended_q <= 1'b0;
      end else if (session_q && port_reset && link_up_q) begin
        reset_ended_q <= 1'b1;
      end
    end
  end

  `OKR_ASSERT(stale_no_session_a, stale_link_q |-> !link_rise && !tx_session_o)
  `OKR_COVER(stale_link_c, stale_link_q && !port_reset)
  `OKR_COVER(restart_after_stale_c, link_rise && reset_ended_q)

  // No interleaving within an output VC on the link. A packet cut by link-down or port
  // reset leaves its VC open until the next session.
  logic [NumVcs-1:0] tx_open_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tx_open_q <= '0;
    end else if (!link_up_i || port_reset) begin
      tx_open_q <= '0;
    end else if (sent) begin
      tx_open_q[tx_flit_o.vc] <= !tx_flit_o.last;
    end
  end

  `OKR_ASSERT(tx_no_interleave_a, sent |-> tx_flit_o.first == !tx_open_q[tx_flit_o.vc])

  // A held discard request waits for at most NumVcs - 1 discard reads of other VCs, each
  // after at most one link read of the same column buffer.
  localparam int unsigned DiscBound = 2 * NumVcs;
  localparam int unsigned DiscWaitW = $clog2(DiscBound + 1);
  logic [NumRows-1:0][NumVcs-1:0][DiscWaitW-1:0] disc_wait_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      disc_wait_q <= '0;
    end else begin
      for (int r = 0; r < NumRows; r++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (!row_disc_req[r][v] || (row_disc_take[r] && row_disc_pick[r][v])) begin
            disc_wait_q[r][v] <= '0;
          end else if (disc_wait_q[r][v] != '1) begin
            disc_wait_q[r][v] <= disc_wait_q[r][v] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar r = 0; r < NumRows; r++) begin : gen_disc_checks
    for (genvar v = 0; v < NumVcs; v++) begin : gen_vc
      `OKR_ASSERT(disc_bound_a, row_disc_req[r][v] |-> 32'(disc_wait_q[r][v]) < DiscBound)
    end
  end
`endif

endmodule
