// One tile of the array: a port's ingress, input buffer, route, switch slice and output.
module okr_tile
  import okr_pkg::*;
#(
    parameter build_e Build = BuildDragonfly,
    parameter int unsigned NumRows = 8,
    parameter int unsigned NumCols = 8
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // Coordinates, tied to constants at the top
    input  logic         [     RowW-1:0]                         my_row_i,
    input  logic         [     ColW-1:0]                         my_col_i,
    input  logic         [    PortW-1:0]                         port_num_i,
    // Link
    input  link_flit_t                                           rx_flit_i,
    output link_credit_t                                         rx_credit_o,
    output link_flit_t                                           tx_flit_o,
    input  link_credit_t                                         tx_credit_i,
    input  logic                                                 link_up_i,
    output logic                                                 ready_o,
    // Row buses and row credits
    output int_flit_t                                            row_o,
    input  int_flit_t    [  MaxCols-1:0]                         row_i,
    output vc_credit_t   [  MaxCols-1:0]                         row_credit_o,
    input  vc_credit_t   [  MaxCols-1:0]                         row_credit_i,
    // Column channels and column credits
    output int_flit_t    [  MaxRows-1:0]                         col_o,
    input  int_flit_t    [  MaxRows-1:0]                         col_i,
    output vc_credit_t   [  MaxRows-1:0]                         col_credit_o,
    input  vc_credit_t   [  MaxRows-1:0]                         col_credit_i,
    // Congestion network
    output logic         [    CongW-1:0]                         level_o,
    input  logic         [  MaxRows-1:0][  CongW-1:0]            col_levels_i,
    output logic         [  MaxRows-1:0][  CongW-1:0]            col_vec_o,
    input  logic         [  MaxCols-1:0][MaxRows-1:0][CongW-1:0] row_vecs_i,
    // CSR tree
    input  glob_cfg_t                                            gcfg_i,
    input  csr_req_t                                             csr_req_i,
    output csr_rsp_t                                             csr_rsp_o,
    output log_rec_t                                             log_o,
    input  logic                                                 log_pop_i,
    output tile_lost_t                                           log_lost_o,
    output logic         [NumCauses-1:0]                         cause_seen_o
);

  `include "okr_assert.svh"

  // RESET STAGES
  // The units take rst_n into a stage of their own, so the registers of the tile take a
  // second stage here and leave reset in the same cycle as the units.
  logic rst_n;
  logic rst_local_n;

  okr_reset_sync #(
      .Stages(1)
  ) u_reset_tile (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  okr_reset_sync #(
      .Stages(1)
  ) u_reset_local (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .rst_no(rst_local_n)
  );

  // CONFIGURATION REGISTER
  // The global configuration crosses the array, so it is registered here like every other
  // signal that arrives from outside the tile.
  glob_cfg_t gcfg_q;

  always_ff @(posedge clk_i or negedge rst_local_n) begin
    if (!rst_local_n) begin
      gcfg_q <= '0;
    end else begin
      gcfg_q <= gcfg_i;
    end
  end

  // TIMESTAMP
  // Every tile leaves reset in the same cycle, so all copies of the count agree. The release
  // assertions below check the depth of every stage.
  logic [TimeW-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_local_n) begin
    if (!rst_local_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // PORT CONFIGURATION
  port_cfg_t cfg;
  port_status_t status;
  table_wr_t tbl_wr;
  table_rd_t tbl_rd;
  logic tbl_rd_valid;
  logic [CodeW-1:0] tbl_rd_data;

  // UNIT EVENTS AND ERROR RECORDS
  port_events_t ingress_events;
  port_events_t inbuf_events;
  port_events_t route_events;
  port_events_t output_events;
  port_events_t events;
  err_rec_t ingress_err;
  err_rec_t inbuf_err;
  err_rec_t route_err;
  err_rec_t output_err;

  // Each cause has a single source, so the merge is an OR.
  assign events = ingress_events | inbuf_events | route_events | output_events;

  // INGRESS CHECKER
  route_req_t route_req;
  route_rsp_t route_rsp;
  ibuf_wr_t ibuf_wr;
  ibuf_rel_t ibuf_rel;
  ibuf_disc_t ibuf_disc;
  vc_credit_t [1:0] ibuf_free;
  logic [1:0] ibuf_free_residue;
  logic [OccW-1:0] ibuf_residue_count;
  logic ibuf_empty;
  logic tx_discard_busy;
  logic rx_session;
  logic rx_session_start;

  okr_ingress #(
      .Build(Build)
  ) u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .rx_flit_i        (rx_flit_i),
      .link_up_i        (link_up_i),
      .ready_o          (ready_o),
      .rx_credit_o      (rx_credit_o),
      .cfg_i            (cfg),
      .now_i            (now_q),
      .route_req_o      (route_req),
      .route_rsp_i      (route_rsp),
      .wr_o             (ibuf_wr),
      .rel_o            (ibuf_rel),
      .disc_o           (ibuf_disc),
      .free_i           (ibuf_free),
      .free_residue_i   (ibuf_free_residue),
      .residue_count_i  (ibuf_residue_count),
      .ibuf_empty_i     (ibuf_empty),
      .tx_discard_busy_i(tx_discard_busy),
      .rx_session_o     (rx_session),
      .session_start_o  (rx_session_start),
      .events_o         (ingress_events),
      .err_o            (ingress_err)
  );

  // INPUT BUFFER
  logic [OccW-1:0] ibuf_occupancy;
  logic [OccW-1:0] ibuf_free_count;

  okr_inbuf #(
      .NumCols(NumCols)
  ) u_inbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .wr_i           (ibuf_wr),
      .rel_i          (ibuf_rel),
      .disc_i         (ibuf_disc),
      .session_start_i(rx_session_start),
      .free_o         (ibuf_free),
      .free_residue_o (ibuf_free_residue),
      .residue_count_o(ibuf_residue_count),
      .empty_o        (ibuf_empty),
      .occupancy_o    (ibuf_occupancy),
      .free_count_o   (ibuf_free_count),
      .row_o          (row_o),
      .row_credit_i   (row_credit_i),
      .cfg_i          (cfg),
      .now_i          (now_q),
      .events_o       (inbuf_events),
      .err_o          (inbuf_err)
  );

  // ROUTE UNIT
  logic [MaxPorts-1:0][CongW-1:0] cong_levels;
  logic table_busy;

  okr_route #(
      .Build  (Build),
      .NumRows(NumRows),
      .NumCols(NumCols)
  ) u_route (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .port_num_i    (port_num_i),
      .gcfg_i        (gcfg_q),
      .cfg_i         (cfg),
      .cong_i        (cong_levels),
      .req_i         (route_req),
      .rsp_o         (route_rsp),
      .tbl_wr_i      (tbl_wr),
      .tbl_rd_i      (tbl_rd),
      .tbl_rd_valid_o(tbl_rd_valid),
      .tbl_rd_data_o (tbl_rd_data),
      .busy_o        (table_busy),
      .events_o      (route_events),
      .err_o         (route_err)
  );

  // CONGESTION SLICE
  logic [OccW-1:0] tx_credits_used;
  logic [9:0] col_occupancy;

  okr_congestion #(
      .NumRows(NumRows),
      .NumCols(NumCols)
  ) u_congestion (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .gcfg_i         (gcfg_q),
      .credits_used_i (tx_credits_used),
      .col_occupancy_i(col_occupancy),
      .level_o        (level_o),
      .col_levels_i   (col_levels_i),
      .col_vec_o      (col_vec_o),
      .row_vecs_i     (row_vecs_i),
      .levels_o       (cong_levels)
  );

  // ROW BUFFERS AND SUBSWITCH
  okr_switch #(
      .NumRows(NumRows),
      .NumCols(NumCols)
  ) u_switch (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .my_col_i    (my_col_i),
      .now_i       (now_q),
      .row_i       (row_i),
      .row_credit_o(row_credit_o),
      .col_o       (col_o),
      .col_credit_i(col_credit_i)
  );

  // COLUMN BUFFERS AND OUTPUT PORT
  logic tx_session;
  logic [NumVcs-1:0] drain;

  okr_output #(
      .Build  (Build),
      .NumRows(NumRows)
  ) u_output (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .col_i            (col_i),
      .col_credit_o     (col_credit_o),
      .tx_flit_o        (tx_flit_o),
      .tx_credit_i      (tx_credit_i),
      .link_up_i        (link_up_i),
      .cfg_i            (cfg),
      .gcfg_i           (gcfg_q),
      .credits_used_o   (tx_credits_used),
      .col_occupancy_o  (col_occupancy),
      .tx_session_o     (tx_session),
      .tx_discard_busy_o(tx_discard_busy),
      .drain_o          (drain),
      .events_o         (output_events),
      .err_o            (output_err)
  );

  // PORT STATUS
  // The output has no separate busy flag, so flits held in the column buffers or a
  // discard in progress stand for an owned or unfinished output VC.
  always_comb begin
    status                 = '0;
    status.ready           = ready_o;
    status.rx_session      = rx_session;
    status.tx_session      = tx_session;
    status.drain           = drain;
    status.occupancy       = ibuf_occupancy;
    status.free_count      = ibuf_free_count;
    status.tx_credits_used = tx_credits_used;
    status.tx_busy         = (col_occupancy != '0) || tx_discard_busy;
    status.table_busy      = table_busy;
  end

  // PORT REGISTERS, COUNTERS AND LOG SLOT
  okr_port_csr u_port_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .port_num_i    (port_num_i),
      .gcfg_i        (gcfg_q),
      .req_i         (csr_req_i),
      .rsp_o         (csr_rsp_o),
      .cfg_o         (cfg),
      .events_i      (events),
      .err_i         ({output_err, route_err, inbuf_err, ingress_err}),
      .status_i      (status),
      .tbl_wr_o      (tbl_wr),
      .tbl_rd_o      (tbl_rd),
      .tbl_rd_valid_i(tbl_rd_valid),
      .tbl_rd_data_i (tbl_rd_data),
      .log_o         (log_o),
      .log_pop_i     (log_pop_i),
      .log_lost_o    (log_lost_o),
      .cause_seen_o  (cause_seen_o)
  );

  // ASSERTIONS
`ifndef OKR_NO_ASSERT
  localparam int unsigned EventBits = NumCauses + 4;

  function automatic logic [EventBits-1:0] event_sources(input port_events_t unit_events);
    logic [EventBits-1:0] sources;
    for (int cause = 0; cause < NumCauses; cause++) begin
      sources[cause] = |unit_events.cause[cause];
    end
    sources[NumCauses+0] = unit_events.rx_pkt;
    sources[NumCauses+1] = unit_events.rx_flit;
    sources[NumCauses+2] = unit_events.tx_pkt;
    sources[NumCauses+3] = unit_events.tx_flit;
    return sources;
  endfunction

  logic [EventBits-1:0][3:0] sources_by_event;
  logic row_target_ok;

  always_comb begin
    logic [3:0][EventBits-1:0] unit_sources;
    unit_sources[0] = event_sources(ingress_events);
    unit_sources[1] = event_sources(inbuf_events);
    unit_sources[2] = event_sources(route_events);
    unit_sources[3] = event_sources(output_events);
    for (int index = 0; index < EventBits; index++) begin
      for (int unit = 0; unit < 4; unit++) begin
        sources_by_event[index][unit] = unit_sources[unit][index];
      end
    end
  end

  assign row_target_ok = ({1'b0, row_o.side.out_row} < (RowW + 1)'(NumRows))
      && ({1'b0, row_o.side.out_col} < (ColW + 1)'(NumCols));

  for (genvar index = 0; index < EventBits; index++) begin : g_event_check
    `OKR_ASSERT(event_single_source_a, $onehot0(sources_by_event[index]))
  end

  `OKR_ASSERT(port_number_a, port_num_i == PortW'(my_row_i * NumCols + my_col_i))
  `OKR_ASSERT(tx_no_poison_a, tx_flit_o.valid |-> !tx_flit_o.poison)
  `OKR_ASSERT(row_target_in_array_a, row_o.valid |-> row_target_ok)
  `OKR_ASSERT_KNOWN(ready_known_a, ready_o)
  `OKR_ASSERT_KNOWN(tx_valid_known_a, tx_flit_o.valid)
  `OKR_ASSERT_KNOWN(rx_credit_valid_known_a, rx_credit_o.valid)
  `OKR_ASSERT_KNOWN(row_valid_known_a, row_o.valid)

  for (genvar row = 0; row < MaxRows; row++) begin : g_col_check
    // A column channel only carries flits for the output at the end of it.
    `OKR_ASSERT(col_target_a,
                col_i[row].valid |-> (col_i[row].side.out_row == my_row_i)
                                     && (col_i[row].side.out_col == my_col_i))
    if (row >= NumRows) begin : g_unused_row
      `OKR_ASSERT(col_unused_idle_a, !col_o[row].valid && !col_credit_o[row].valid)
    end
  end

  for (genvar col = NumCols; col < MaxCols; col++) begin : g_unused_col
    `OKR_ASSERT(row_credit_unused_idle_a, !row_credit_o[col].valid)
  end

  // RESET RELEASE
  // The tile stage releases one cycle after rst_ni rises and every stage behind it two, so
  // each register of the tile leaves reset in the same cycle. They clear with rst_ni.
  localparam int unsigned InnerStages = 9 + NumCols;

  logic [1:0] rst_seen_q;  // rst_ni in the last two cycles, newest in bit 0
  logic [InnerStages-1:0] inner_rst_n;

  always_ff @(posedge clk_i) begin
    rst_seen_q <= {rst_seen_q[0], rst_ni};
  end

  assign inner_rst_n[0] = rst_local_n;
  assign inner_rst_n[1] = u_ingress.rst_n;
  assign inner_rst_n[2] = u_inbuf.rst_n;
  assign inner_rst_n[3] = u_route.rst_n;
  assign inner_rst_n[4] = u_congestion.rst_n;
  assign inner_rst_n[5] = u_output.rst_n;
  assign inner_rst_n[6] = u_port_csr.rst_n;
  assign inner_rst_n[7] = u_switch.rst_xbar_n;
  assign inner_rst_n[8] = u_switch.u_alloc.rst_n;

  for (genvar col = 0; col < NumCols; col++) begin : g_row_buf_reset
    assign inner_rst_n[9+col] = u_switch.gen_row_buf[col].u_row_buf.rst_n;
  end

  tile_stage_release_a :
  assert property (@(posedge clk_i) rst_n == (rst_ni && rst_seen_q[0]))
  else $error("%m: tile reset stage out of step with rst_ni");

  inner_stage_release_a :
  assert property (@(posedge clk_i) inner_rst_n == {InnerStages{rst_ni && (&rst_seen_q)}})
  else $error("%m: unit reset stages out of step with rst_ni: %b", inner_rst_n);
`endif

endmodule
