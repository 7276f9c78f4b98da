// Router top: reset synchronizer, CSR block and the array of tiles with their wiring.
module okr_router
  import okr_pkg::*;
#(
    parameter build_e Build = BuildDragonfly,
    parameter int unsigned NumRows = 8,
    parameter int unsigned NumCols = 8,
    localparam int unsigned NumPorts = NumRows * NumCols
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Links
    input  link_flit_t   [NumPorts-1:0] rx_flit_i,
    output link_credit_t [NumPorts-1:0] rx_credit_o,
    output link_flit_t   [NumPorts-1:0] tx_flit_o,
    input  link_credit_t [NumPorts-1:0] tx_credit_i,
    input  logic         [NumPorts-1:0] link_up_i,
    output logic         [NumPorts-1:0] ready_o,
    // APB
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic         [        31:0] paddr_i,
    input  logic         [        31:0] pwdata_i,
    input  logic         [         3:0] pstrb_i,
    input  logic         [         2:0] pprot_i,
    output logic         [        31:0] prdata_o,
    output logic                        pready_o,
    output logic                        pslverr_o,
    output logic                        irq_o
);

  `include "okr_assert.svh"

  if (NumRows > MaxRows || NumCols > MaxCols || NumRows < 2 || NumCols < 2
      || (NumRows & (NumRows - 1)) != 0 || (NumCols & (NumCols - 1)) != 0) begin : g_bad_size
    $error("okr_router: NumRows and NumCols must be powers of two from 2 to 8");
  end

  // RESET
  // Release is pipelined so that every timing run sees each segment whole. The tiles and
  // the CSR block each add a stage and then one per unit, so the glue registers take two.
  logic rst_n;
  logic rst_csr_n;
  logic rst_glue_n;

  okr_reset_sync #(
      .Stages(2)
  ) u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  okr_reset_sync #(
      .Stages(1)
  ) u_reset_csr (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .rst_no(rst_csr_n)
  );

  okr_reset_sync #(
      .Stages(1)
  ) u_reset_glue (
      .clk_i (clk_i),
      .rst_ni(rst_csr_n),
      .rst_no(rst_glue_n)
  );

  // CSR BLOCK
  glob_cfg_t gcfg;
  csr_req_t csr_req;
  csr_rsp_t csr_rsp_q;
  log_rec_t [NumPorts-1:0] tile_log;
  logic [NumPorts-1:0] tile_log_pop;
  logic [NumCauses-1:0] cause_seen_q;
  tile_lost_t [NumPorts-1:0] log_lost_q;

  okr_csr #(
      .Build  (Build),
      .NumRows(NumRows),
      .NumCols(NumCols)
  ) u_csr (
      .clk_i       (clk_i),
      .rst_ni      (rst_csr_n),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .irq_o       (irq_o),
      .gcfg_o      (gcfg),
      .req_o       (csr_req),
      .rsp_i       (csr_rsp_q),
      .log_i       (tile_log),
      .log_pop_o   (tile_log_pop),
      .cause_seen_i(cause_seen_q),
      .log_lost_i  (log_lost_q)
  );

  // ARRAY WIRING
  // Tile outputs by (row, column). A tile drives credits and column channels toward
  // every slot of the largest array, and those beyond this array are left open.
  int_flit_t [NumRows-1:0][NumCols-1:0] row_bus;
  logic [NumRows-1:0][NumCols-1:0][CongW-1:0] level;
  logic [NumRows-1:0][NumCols-1:0][MaxRows-1:0][CongW-1:0] col_vec;
  /* verilator lint_off UNUSEDSIGNAL */
  vc_credit_t [NumRows-1:0][NumCols-1:0][MaxCols-1:0] row_credit;
  int_flit_t [NumRows-1:0][NumCols-1:0][MaxRows-1:0] col_bus;
  vc_credit_t [NumRows-1:0][NumCols-1:0][MaxRows-1:0] col_credit;
  /* verilator lint_on UNUSEDSIGNAL */
  csr_rsp_t [NumPorts-1:0] tile_rsp;
  logic [NumPorts-1:0][NumCauses-1:0] tile_cause_seen;
  tile_lost_t [NumPorts-1:0] tile_log_lost;

  for (genvar row = 0; row < NumRows; row++) begin : g_row
    for (genvar col = 0; col < NumCols; col++) begin : g_col
      localparam int unsigned Port = row * NumCols + col;

      // Inputs gathered from the tiles of this row and column
      int_flit_t [MaxCols-1:0] row_in;
      vc_credit_t [MaxCols-1:0] row_credit_in;
      logic [MaxCols-1:0][MaxRows-1:0][CongW-1:0] row_vecs;
      int_flit_t [MaxRows-1:0] col_in;
      vc_credit_t [MaxRows-1:0] col_credit_in;
      logic [MaxRows-1:0][CongW-1:0] col_levels;

      for (genvar peer_col = 0; peer_col < MaxCols; peer_col++) begin : g_row_peer
        if (peer_col < NumCols) begin : g_used
          assign row_in[peer_col] = row_bus[row][peer_col];
          assign row_credit_in[peer_col] = row_credit[row][peer_col][col];
          assign row_vecs[peer_col] = col_vec[row][peer_col];
        end else begin : g_unused
          assign row_in[peer_col] = '0;
          assign row_credit_in[peer_col] = '0;
          assign row_vecs[peer_col] = '0;
        end
      end

      for (genvar peer_row = 0; peer_row < MaxRows; peer_row++) begin : g_col_peer
        if (peer_row < NumRows) begin : g_used
          assign col_in[peer_row] = col_bus[peer_row][col][row];
          assign col_credit_in[peer_row] = col_credit[peer_row][col][row];
          assign col_levels[peer_row] = level[peer_row][col];
        end else begin : g_unused
          assign col_in[peer_row] = '0;
          assign col_credit_in[peer_row] = '0;
          assign col_levels[peer_row] = '0;
        end
      end

      okr_tile #(
          .Build  (Build),
          .NumRows(NumRows),
          .NumCols(NumCols)
      ) u_tile (
          .clk_i       (clk_i),
          .rst_ni      (rst_n),
          .my_row_i    (RowW'(row)),
          .my_col_i    (ColW'(col)),
          .port_num_i  (PortW'(Port)),
          .rx_flit_i   (rx_flit_i[Port]),
          .rx_credit_o (rx_credit_o[Port]),
          .tx_flit_o   (tx_flit_o[Port]),
          .tx_credit_i (tx_credit_i[Port]),
          .link_up_i   (link_up_i[Port]),
          .ready_o     (ready_o[Port]),
          .row_o       (row_bus[row][col]),
          .row_i       (row_in),
          .row_credit_o(row_credit[row][col]),
          .row_credit_i(row_credit_in),
          .col_o       (col_bus[row][col]),
          .col_i       (col_in),
          .col_credit_o(col_credit[row][col]),
          .col_credit_i(col_credit_in),
          .level_o     (level[row][col]),
          .col_levels_i(col_levels),
          .col_vec_o   (col_vec[row][col]),
          .row_vecs_i  (row_vecs),
          .gcfg_i      (gcfg),
          .csr_req_i   (csr_req),
          .csr_rsp_o   (tile_rsp[Port]),
          .log_o       (tile_log[Port]),
          .log_pop_i   (tile_log_pop[Port]),
          .log_lost_o  (tile_log_lost[Port]),
          .cause_seen_o(tile_cause_seen[Port])
      );
    end
  end

  // CSR RESPONSE MERGE
  // Only the addressed tile answers, so the responses merge with OR. The merge and the
  // status bits are registered once here because they cross the whole array.
  csr_rsp_t rsp_merge;
  logic [NumCauses-1:0] cause_seen_merge;

  always_comb begin
    rsp_merge = '0;
    cause_seen_merge = '0;
    for (int port = 0; port < NumPorts; port++) begin
      rsp_merge = rsp_merge | tile_rsp[port];
      cause_seen_merge = cause_seen_merge | tile_cause_seen[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_glue_n) begin
    if (!rst_glue_n) begin
      csr_rsp_q <= '0;
      cause_seen_q <= '0;
      log_lost_q <= '0;
    end else begin
      csr_rsp_q <= rsp_merge;
      cause_seen_q <= cause_seen_merge;
      log_lost_q <= tile_log_lost;
    end
  end

  // ASSERTIONS
`ifndef OKR_NO_ASSERT
  logic [NumPorts-1:0] rsp_valid;

  // The assertion macros name rst_ni, and the tile responses leave reset with rst_glue_n.
  for (genvar port = 0; port < NumPorts; port++) begin : g_rsp_check
    assign rsp_valid[port] = tile_rsp[port].valid;

    // A tile that does not answer drives zero, or the OR merge would corrupt the answer.
    rsp_idle_zero_a :
    assert property (@(posedge clk_i) disable iff (!rst_glue_n) !tile_rsp[port].valid |-> (tile_rsp[port] == '0))
    else $error("%m: tile %0d drove response data without valid", port);
  end

  tile_rsp_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_glue_n) $onehot0(rsp_valid))
  else $error("%m: more than one tile answered a CSR request");

  // RESET RELEASE
  // Each stage must release a fixed number of cycles after rst_ni rises and clear with it.
  // Every tile checks its own stages against the rst_n it takes from here, so together these
  // show that every register of the router leaves reset in the same cycle.
  logic [3:0] rst_seen_q;  // rst_ni in the last four cycles, newest in bit 0

  always_ff @(posedge clk_i) begin
    rst_seen_q <= {rst_seen_q[2:0], rst_ni};
  end

  sync_release_a :
  assert property (@(posedge clk_i) rst_n == (rst_ni && (&rst_seen_q[1:0])))
  else $error("%m: synchronized reset out of step with rst_ni");

  csr_stage_release_a :
  assert property (@(posedge clk_i) rst_csr_n == (rst_ni && (&rst_seen_q[2:0])))
  else $error("%m: CSR reset stage out of step with rst_ni");

  glue_stage_release_a :
  assert property (@(posedge clk_i) {rst_glue_n, u_csr.rst_n} == {2{rst_ni && (&rst_seen_q)}})
  else $error("%m: glue or CSR block reset stage out of step with rst_ni");
`endif

endmodule
