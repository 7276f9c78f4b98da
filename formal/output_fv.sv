// Formal harness: the output port drives its tx credit unit as the tx credit proofs assume.
module okr_output_fv
  import okr_pkg::*;
(
    input logic                                clk_i,
    input int_flit_t    [MaxRows-1:0]          col_i,
    input link_credit_t                        tx_credit_i,
    input logic                                link_up_i,
    input port_cfg_t                           cfg_i,
    input glob_cfg_t                           gcfg_i
);

  localparam int unsigned NumRows = 2;

  // RESET
  // The initial value is formal-only. It holds reset in the first cycle and never again.
  // The unit releases its registers one cycle later through its reset stage, and the
  // models and checks here release with them.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = u_dut.rst_n;

  // DESIGN
  vc_credit_t   [MaxRows-1:0] col_credit;
  link_flit_t                 tx_flit;
  logic         [   OccW-1:0] credits_used;
  logic         [        9:0] col_occupancy;
  logic                       tx_session;
  logic                       tx_discard_busy;
  logic         [ NumVcs-1:0] drain;
  port_events_t               events;
  err_rec_t                   err;

  okr_output #(
      .Build  (BuildDragonfly),
      .NumRows(NumRows)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (started_q),
      .col_i            (col_i),
      .col_credit_o     (col_credit),
      .tx_flit_o        (tx_flit),
      .tx_credit_i      (tx_credit_i),
      .link_up_i        (link_up_i),
      .cfg_i            (cfg_i),
      .gcfg_i           (gcfg_i),
      .credits_used_o   (credits_used),
      .col_occupancy_o  (col_occupancy),
      .tx_session_o     (tx_session),
      .tx_discard_busy_o(tx_discard_busy),
      .drain_o          (drain),
      .events_o         (events),
      .err_o            (err)
  );

  // SESSION GLUE OF THE TX CREDIT PROOFS
  // The link is seen one cycle late. A session runs from a cycle the link is seen up outside
  // port reset, having been seen down since the last session ended, to a cycle it is seen
  // down or port reset is set. The tx credit proofs take as their seen link one that is up
  // in every cycle of the session and in the cycle port reset ends it. Credits reload in the
  // first cycle of the session, and returns and starts are taken from the next cycle on.
  // Starts come one at a time and only then. The raw credit input and the pool sizes go
  // straight to the unit.
  logic link_up_q;
  logic seen_down_q;
  logic run;
  logic run_q;

  assign run = link_up_q && !cfg_i.port_reset && (run_q || seen_down_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q   <= 1'b0;
      seen_down_q <= 1'b0;
      run_q       <= 1'b0;
    end else begin
      link_up_q   <= link_up_i;
      seen_down_q <= !link_up_q || (seen_down_q && !run);
      run_q       <= run;
    end
  end

  // The session state of the port matches this model, so the induction holds.
  session_p: assert property (@(posedge clk_i) !rst_ni || u_dut.session_q == run_q);
  armed_p: assert property (@(posedge clk_i) !rst_ni || u_dut.armed_q == seen_down_q);
  link_seen_p: assert property (@(posedge clk_i) !rst_ni || u_dut.link_up_q == link_up_q);
  status_p: assert property (@(posedge clk_i) !rst_ni || tx_session == run_q);

  logic [NumVcs-1:0] grant;

  assign grant = u_dut.u_tx_credit.start_grant_i;

  accept_p:
  assert property (@(posedge clk_i) !rst_ni
                   || u_dut.u_tx_credit.accept_i == (link_up_q && run_q));
  reload_p:
  assert property (@(posedge clk_i) !rst_ni
                   || u_dut.u_tx_credit.reload_i == (run && !run_q));
  credit_in_p:
  assert property (@(posedge clk_i) !rst_ni || u_dut.u_tx_credit.tx_credit_i == tx_credit_i);
  pool_sizes_p:
  assert property (@(posedge clk_i) !rst_ni
                   || (u_dut.u_tx_credit.ds_reserve_i == cfg_i.ds_reserve
                       && u_dut.u_tx_credit.ds_shared_i == cfg_i.ds_shared));
  one_start_p: assert property (@(posedge clk_i) !rst_ni || (grant & (grant - 1'b1)) == '0);

  // START LENGTH AGAINST THE CREDITS
  // A start never asks for more than its VC has. A start within the reserve relies on the
  // reserve never exceeding what the VC has, which the tx credit pool tasks prove.
  logic [NumVcs-1:0] reserve_in_avail;
  logic [  LenW-1:0] grant_len;
  logic [    OccW:0] grant_avail;

  always_comb begin
    grant_len   = '0;
    grant_avail = '0;
    for (int v = 0; v < NumVcs; v++) begin
      reserve_in_avail[v] = u_dut.reserve[v] <= u_dut.avail[v];
      if (grant[v]) begin
        grant_len   = u_dut.start_req_len[v];
        grant_avail = u_dut.avail[v];
      end
    end
  end

  reserve_avail_m:
  assume property (@(posedge clk_i) !rst_ni || !u_dut.u_tx_credit.accept_i
                   || reserve_in_avail == '1);
  start_fits_p:
  assert property (@(posedge clk_i) !rst_ni || grant == '0 || (OccW + 1)'(grant_len) <= grant_avail);
  start_session_p:
  assert property (@(posedge clk_i) !rst_ni || grant == '0 || (run && run_q));

endmodule
