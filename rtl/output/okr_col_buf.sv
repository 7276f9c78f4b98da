// Column buffer for the packets of one source row, eight VCs of eight flits.
module okr_col_buf (
    input logic clk_i,
    input logic rst_ni,
    input okr_pkg::int_flit_t col_i,  // raw
    output okr_pkg::vc_credit_t col_credit_o,
    output logic [okr_pkg::NumVcs-1:0] start_vis_o,  // unclaimed first flit at the head
    output logic [okr_pkg::NumVcs-1:0][okr_pkg::LenW-1:0] start_len_o,
    input logic [okr_pkg::NumVcs-1:0] claim_i,
    output logic [okr_pkg::NumVcs-1:0] flit_rdy_o,  // head flit belongs to a claim
    input logic [okr_pkg::NumVcs-1:0] drain_i,
    output logic [okr_pkg::NumVcs-1:0] drain_rdy_o,  // head flit belongs to a drain
    output logic drain_start_o,
    output logic [okr_pkg::NumVcs-1:0] waiting_o,
    input logic rd_valid_i,
    input logic [okr_pkg::VcW-1:0] rd_vc_i,
    output logic [okr_pkg::FlitW+1:0] rd_data_o,  // {first, last, data}
    output logic [okr_pkg::SwBufIdxW:0] occupancy_o
);

  import okr_pkg::*;

  `include "okr_assert.svh"

  localparam int unsigned PtrW = $clog2(VcDepth);
  localparam int unsigned OwedW = VcDepthW + 1;  // a drain may owe the rest of two packets
  localparam int unsigned RamW = FlitW + 2;
  localparam int unsigned BufOccW = SwBufIdxW + 1;

  // COLUMN CHANNEL REGISTER
  logic                   col_valid_q;
  flit_side_t             col_side_q;
  logic       [FlitW-1:0] col_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_valid_q <= 1'b0;
      col_side_q  <= '0;
    end else begin
      col_valid_q <= col_i.valid;
      col_side_q  <= col_i.side;
    end
  end

  always_ff @(posedge clk_i) begin
    col_data_q <= col_i.data;
  end

  // STATE
  logic [      NumVcs-1:0][    PtrW-1:0] wr_ptr_q;
  logic [      NumVcs-1:0][    PtrW-1:0] rd_ptr_q;
  logic [      NumVcs-1:0][    PtrW-1:0] claim_ptr_q;
  logic [      NumVcs-1:0][VcDepthW-1:0] count_q;
  logic [      NumVcs-1:0][VcDepthW-1:0] starts_q;  // unclaimed first flits held
  logic [      NumVcs-1:0][   OwedW-1:0] owed_q;  // drained flits still to be read
  logic [     BufOccW-1:0]               occupancy_q;
  logic [SwBufEntries-1:0][    LenW-1:0] len_q;  // packet length, valid at first flits

  // WRITE AND READ DECODE
  logic [      NumVcs-1:0]               wr_vc;
  logic [      NumVcs-1:0]               rd_vc;
  logic [      NumVcs-1:0]               wr_first;
  logic [   SwBufIdxW-1:0]               waddr;
  logic [   SwBufIdxW-1:0]               raddr;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      wr_vc[v]    = col_valid_q && (col_side_q.out_vc == VcW'(v));
      rd_vc[v]    = rd_valid_i && (rd_vc_i == VcW'(v));
      wr_first[v] = wr_vc[v] && col_side_q.first;
    end
    waddr = {col_side_q.out_vc, wr_ptr_q[col_side_q.out_vc]};
    raddr = {rd_vc_i, rd_ptr_q[rd_vc_i]};
  end

  // PACKET STARTS
  // The first flit in the channel register is visible in the cycle it is written.
  logic [NumVcs-1:0]           head_vis;
  logic [NumVcs-1:0][LenW-1:0] head_len;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      head_vis[v] = (starts_q[v] != '0) || wr_first[v];
      if (starts_q[v] != '0) begin
        head_len[v] = len_q[{VcW'(v), claim_ptr_q[v]}];
      end else begin
        head_len[v] = col_side_q.len;
      end
      start_vis_o[v] = head_vis[v] && (owed_q[v] == '0);
      start_len_o[v] = head_len[v];
      flit_rdy_o[v]  = (count_q[v] != '0) && (owed_q[v] == '0);
      drain_rdy_o[v] = (count_q[v] != '0) && (owed_q[v] != '0);
      waiting_o[v]   = head_vis[v];
    end
  end

  // DRAIN PICK
  // One drained packet per cycle keeps the drain count within one event field.
  logic [NumVcs-1:0] drain_req;
  logic [NumVcs-1:0] drain_claim;
  logic              drain_any;

  assign drain_req = drain_i & head_vis;

  okr_rr_arb #(
      .N(NumVcs)
  ) u_drain_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (drain_req),
      .advance_i(1'b1),
      .grant_o  (drain_claim),
      .valid_o  (drain_any)
  );

  assign drain_start_o = drain_any;

  // POINTERS AND COUNTS
  logic [NumVcs-1:0] claim_any;

  assign claim_any = claim_i | drain_claim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      claim_ptr_q <= '0;
      count_q     <= '0;
      starts_q    <= '0;
      owed_q      <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (wr_vc[v]) begin
          wr_ptr_q[v] <= wr_ptr_q[v] + 1'b1;
        end
        if (rd_vc[v]) begin
          rd_ptr_q[v] <= rd_ptr_q[v] + 1'b1;
        end
        if (claim_any[v]) begin
          claim_ptr_q[v] <= claim_ptr_q[v] + head_len[v][PtrW-1:0];
        end
        count_q[v] <= count_q[v] + VcDepthW'(wr_vc[v]) - VcDepthW'(rd_vc[v]);
        starts_q[v] <= starts_q[v] + VcDepthW'(wr_first[v]) - VcDepthW'(claim_any[v]);
        owed_q[v]   <= owed_q[v] + (drain_claim[v] ? OwedW'(head_len[v]) : '0)
                       - OwedW'(rd_vc[v] && (owed_q[v] != '0));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + BufOccW'(col_valid_q) - BufOccW'(rd_valid_i);
    end
  end

  assign occupancy_o = occupancy_q;

  // LENGTH FLOPS
  always_ff @(posedge clk_i) begin
    if (col_valid_q) begin
      len_q[waddr] <= col_side_q.len;
    end
  end

  // FLIT STORAGE
  okr_ram_1r1w #(
      .Depth(SwBufEntries),
      .Width(RamW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (col_valid_q),
      .waddr_i(waddr),
      .wdata_i({col_side_q.first, col_side_q.last, col_data_q}),
      .re_i   (rd_valid_i),
      .raddr_i(raddr),
      .rdata_o(rd_data_o)
  );

  // COLUMN CREDIT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_credit_o <= '0;
    end else begin
      col_credit_o.valid <= rd_valid_i;
      col_credit_o.vc    <= rd_vc_i;
    end
  end

  // Arrival time and routing fields are not needed past the column channel.
  logic unused_side;
  assign unused_side = ^{col_side_q.out_row, col_side_q.out_col, col_side_q.arrival};

  // ASSERTIONS
`ifndef OKR_NO_ASSERT
  logic [SwBufEntries-1:0] first_q;

  always_ff @(posedge clk_i) begin
    if (col_valid_q) begin
      first_q[waddr] <= col_side_q.first;
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : gen_vc_checks
    `OKR_ASSERT(count_range_a, count_q[v] <= VcDepthW'(VcDepth))
    `OKR_ASSERT(starts_range_a, starts_q[v] <= VcDepthW'(VcDepth))
    `OKR_ASSERT(claim_visible_a, claim_i[v] |-> start_vis_o[v])
    `OKR_ASSERT(claim_single_a, !(claim_i[v] && drain_claim[v]))
    `OKR_ASSERT(claim_first_a,
                claim_any[v] && (starts_q[v] != '0) |-> first_q[{VcW'(v), claim_ptr_q[v]}])
    `OKR_ASSERT(bypass_slot_a,
                claim_any[v] && (starts_q[v] == '0) |-> claim_ptr_q[v] == wr_ptr_q[v])
    `OKR_ASSERT(owed_range_a, owed_q[v] <= OwedW'(2 * MaxPktFlits))
  end

  // DRAIN GRANT BOUND
  // Cycles that a drain request has been held without a pick. Every cycle with a request
  // picks one, so a held request waits for at most NumVcs - 1 picks of other VCs.
  localparam int unsigned DrainBound = NumVcs;
  localparam int unsigned DrainWaitW = $clog2(DrainBound + 1);
  logic [NumVcs-1:0][DrainWaitW-1:0] drain_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wait_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (!drain_req[v] || drain_claim[v]) begin
          drain_wait_q[v] <= '0;
        end else if (drain_wait_q[v] != '1) begin
          drain_wait_q[v] <= drain_wait_q[v] + 1'b1;
        end
      end
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : gen_drain_checks
    `OKR_ASSERT(drain_bound_a, drain_req[v] |-> 32'(drain_wait_q[v]) < DrainBound)
  end
`endif

  `OKR_ASSERT(no_overflow_a, col_valid_q |-> count_q[col_side_q.out_vc] != VcDepthW'(VcDepth))
  `OKR_ASSERT(no_underflow_a, rd_valid_i |-> count_q[rd_vc_i] != '0)
  `OKR_ASSERT(
      first_len_a,
      col_valid_q && col_side_q.first |-> (col_side_q.len != '0) && (col_side_q.len <= LenW'(MaxPktFlits)))
  `OKR_ASSERT_KNOWN(col_valid_known_a, col_valid_q)

endmodule
