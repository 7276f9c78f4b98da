// Switch half of a tile: row buffers, subswitch allocator and crossbar to the column channels.
module okr_switch #(
    parameter int unsigned NumRows = 8,
    parameter int unsigned NumCols = 8
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                [   okr_pkg::ColW-1:0] my_col_i,
    input  logic                [  okr_pkg::TimeW-1:0] now_i,
    input  okr_pkg::int_flit_t  [okr_pkg::MaxCols-1:0] row_i,
    output okr_pkg::vc_credit_t [okr_pkg::MaxCols-1:0] row_credit_o,
    output okr_pkg::int_flit_t  [okr_pkg::MaxRows-1:0] col_o,
    input  okr_pkg::vc_credit_t [okr_pkg::MaxRows-1:0] col_credit_i
);

  import okr_pkg::*;

  `include "okr_assert.svh"

  // RESET STAGE
  // The row buffers and the allocator take rst_ni into stages of their own. The crossbar
  // selects take this one, so they leave reset in the same cycle.
  logic rst_xbar_n;

  okr_reset_sync #(
      .Stages(1)
  ) u_reset_xbar (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_xbar_n)
  );

  // ROW BUFFERS
  logic       [NumCols-1:0][NumVcs-1:0]            head_valid;
  flit_side_t [NumCols-1:0][NumVcs-1:0]            head_side;
  logic       [NumCols-1:0][NumVcs-1:0][TimeW-2:0] head_key;
  logic       [NumCols-1:0]                        grant;
  logic       [NumCols-1:0][   VcW-1:0]            grant_vc;
  int_flit_t  [NumCols-1:0]                        buf_flit;

  for (genvar c = 0; c < NumCols; c++) begin : gen_row_buf
    okr_row_buf u_row_buf (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .my_col_i    (my_col_i),
        .now_i       (now_i),
        .row_i       (row_i[c]),
        .head_valid_o(head_valid[c]),
        .head_side_o (head_side[c]),
        .head_key_o  (head_key[c]),
        .grant_i     (grant[c]),
        .grant_vc_i  (grant_vc[c]),
        .credit_o    (row_credit_o[c]),
        .flit_o      (buf_flit[c])
    );
  end

  for (genvar c = NumCols; c < MaxCols; c++) begin : gen_no_row_credit
    assign row_credit_o[c] = '0;
  end

  // ALLOCATOR
  logic [NumRows-1:0][NumCols-1:0] col_grant;

  okr_sw_alloc #(
      .NumRows(NumRows),
      .NumCols(NumCols)
  ) u_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .head_valid_i(head_valid),
      .head_side_i (head_side),
      .head_key_i  (head_key),
      .col_credit_i(col_credit_i[NumRows-1:0]),
      .grant_o     (grant),
      .grant_vc_o  (grant_vc),
      .col_grant_o (col_grant)
  );

  // CROSSBAR
  // The selects follow the grant through the RAM read, so the path from the RAM output
  // to col_o is one AND-OR level of NumCols inputs and the flit leaves unregistered.
  logic [NumRows-1:0][NumCols-1:0] sel_read_q;
  logic [NumRows-1:0][NumCols-1:0] sel_out_q;

  always_ff @(posedge clk_i or negedge rst_xbar_n) begin
    if (!rst_xbar_n) begin
      sel_read_q <= '0;
      sel_out_q  <= '0;
    end else begin
      sel_read_q <= col_grant;
      sel_out_q  <= sel_read_q;
    end
  end

  always_comb begin
    col_o = '0;
    for (int r = 0; r < NumRows; r++) begin
      for (int c = 0; c < NumCols; c++) begin
        if (sel_out_q[r][c]) begin
          col_o[r] |= buf_flit[c];
        end
      end
    end
  end

  // UNUSED INPUTS
  logic unused_inputs;
  always_comb begin
    unused_inputs = 1'b0;
    for (int c = NumCols; c < MaxCols; c++) begin
      unused_inputs ^= ^row_i[c];
    end
    for (int r = NumRows; r < MaxRows; r++) begin
      unused_inputs ^= ^col_credit_i[r];
    end
  end

  // ASSERTIONS
  for (genvar r = 0; r < NumRows; r++) begin : gen_col_checks
    `OKR_ASSERT(sel_onehot_a, $onehot0(sel_out_q[r]))
    `OKR_ASSERT(col_row_a, col_o[r].valid |-> col_o[r].side.out_row == RowW'(r))
    `OKR_ASSERT(col_col_a, col_o[r].valid |-> col_o[r].side.out_col == my_col_i)
    `OKR_ASSERT_KNOWN(col_valid_known_a, col_o[r].valid)
  end

`ifndef OKR_NO_ASSERT
  logic [NumCols-1:0] buf_valid;
  logic [NumCols-1:0] buf_selected;
  always_comb begin
    buf_selected = '0;
    for (int c = 0; c < NumCols; c++) begin
      buf_valid[c] = buf_flit[c].valid;
    end
    for (int r = 0; r < NumRows; r++) begin
      buf_selected |= sel_out_q[r];
    end
  end
  `OKR_ASSERT(flit_has_select_a, buf_valid == buf_selected)

  // PACKET ORDER PER COLUMN BUFFER VC
  // Tracks from col_o which row buffer has a packet open on each (row, VC), independently
  // of the allocator locks.
  logic [NumRows-1:0][NumVcs-1:0]              open_q;
  logic [NumRows-1:0][NumVcs-1:0][NumCols-1:0] source_q;

  always_ff @(posedge clk_i or negedge rst_xbar_n) begin
    if (!rst_xbar_n) begin
      open_q   <= '0;
      source_q <= '0;
    end else begin
      for (int r = 0; r < NumRows; r++) begin
        if (col_o[r].valid) begin
          open_q[r][col_o[r].side.out_vc] <= !col_o[r].side.last;
          if (col_o[r].side.first) begin
            source_q[r][col_o[r].side.out_vc] <= sel_out_q[r];
          end
        end
      end
    end
  end

  for (genvar r = 0; r < NumRows; r++) begin : gen_order_checks
    `OKR_ASSERT(no_interleave_a,
                col_o[r].valid && open_q[r][col_o[r].side.out_vc]
                |-> !col_o[r].side.first && source_q[r][col_o[r].side.out_vc] == sel_out_q[r])
    `OKR_ASSERT(packet_starts_a,
                col_o[r].valid && !open_q[r][col_o[r].side.out_vc] |-> col_o[r].side.first)
  end
`endif

endmodule
