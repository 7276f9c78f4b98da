// Binds the cover modules into the design.
bind okr_ingress okr_ingress_cover u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .active       (active),
    .rx_first_q   (rx_first_q),
    .rx_last_q    (rx_last_q),
    .rx_vc_q      (rx_vc_q),
    .state_q      (state_q),
    .framing_q    (framing_q),
    .header_fault (header_fault),
    .payload_fault(payload_fault),
    .expire       (expire),
    .session_end  (session_end),
    .route_rsp_i  (route_rsp_i),
    .used_q       (u_acct.used_q)
);

bind okr_rx_acct okr_rx_acct_cover #(
    .UsedW(UsedW)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wr_valid_i  (wr_valid_i),
    .wr_vc_i     (wr_vc_i),
    .slot_avail_o(slot_avail_o),
    .used_q      (used_q),
    .shared_q    (shared_q)
);

bind okr_inbuf okr_inbuf_cover u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rel_valid   (rel_i.valid),
    .rel_open_old(rel_open_old),
    .rel_age     (rel_age)
);

bind okr_route okr_route_cover u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_valid (req_i.valid),
    .table_bank(gcfg_i.table_bank),
    .busy_o    (busy_o)
);

bind okr_tx_credit okr_tx_credit_cover #(
    .OutW(OutW)
) u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .ret_hit(ret_hit),
    .excess (excess),
    .out_q  (out_q)
);

bind okr_out_vc_alloc okr_out_vc_cover #(
    .NumRows(NumRows)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .head_valid  (head_q.valid),
    .head_started(head_q.started),
    .head_issued (head_q.issued),
    .head_disc   (head_q.disc),
    .next_valid  (next_q.valid),
    .link_fall_i (link_fall_i),
    .port_reset_i(port_reset_i),
    .drain_i     (drain_i),
    .start_vis_i (start_vis_i)
);

bind okr_output okr_output_cover #(
    .NumRows(NumRows)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .buf_waiting(buf_waiting),
    .drain_rdy  (drain_rdy)
);

bind okr_rr_arb okr_rr_arb_cover #(
    .N(N)
) u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .advance_i(advance_i)
);

bind okr_sw_arb okr_sw_arb_cover #(
    .N   (N),
    .KeyW(KeyW)
) u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (req_i),
    .urgent_i(urgent_i),
    .key_i   (key_i),
    .hold_i  (hold_i),
    .oldest  (oldest)
);

bind okr_link_arb okr_link_arb_cover u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (req_i),
    .mask_i (mask_i),
    .valid_o(valid_o),
    .blocked(blocked)
);

bind okr_csr okr_csr_cover u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start         (start),
    .pwrite_i      (pwrite_i),
    .pprot_i       (pprot_i),
    .pstrb_i       (pstrb_i),
    .aligned       (aligned),
    .in_global     (in_global),
    .glob_mapped   (glob_mapped),
    .in_port       (in_port),
    .in_table      (in_table),
    .glob_read_only(glob_read_only),
    .held          (held),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .cause_seen_i  (cause_seen_i)
);

bind okr_port_csr okr_port_csr_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .port_num_i (port_num_i),
    .port_access(port_access),
    .write      (req_q.write),
    .addr       (req_q.addr),
    .mapped     (mapped),
    .read_only  (read_only),
    .events_i   (events_i)
);

bind okr_err_log okr_err_log_cover u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lost_clear_i(lost_clear_i),
    .lost_event_o(lost_event_o),
    .lost_inc_q  (lost_inc_q)
);
