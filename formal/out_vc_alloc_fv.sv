// Formal harness: packets of one output VC are read whole and one after another.
module okr_out_vc_alloc_fv
  import okr_pkg::*;
#(
    parameter int unsigned NumRows = 2
) (
    input logic                             clk_i,
    input logic [NumRows-1:0]               start_vis_i,
    input logic [NumRows-1:0][    LenW-1:0] start_len_i,
    input logic [NumRows-1:0]               flit_rdy_i,
    input logic                             active_i,
    input logic                             link_fall_i,
    input logic                             port_reset_i,
    input logic                             drain_i,
    input logic                             hold_i,
    input logic                             hdr_queued_i,
    input logic                             kill_i,
    input logic [                  9:0]     avail_i,
    input logic [                  9:0]     reserve_i,
    input logic                             shared_ok_i,
    input logic                             start_grant_i,
    input logic                             link_grant_i,
    input logic                             disc_grant_i
);

  localparam int unsigned AvailW = 10;
  localparam int unsigned RowIdxW = (NumRows > 1) ? $clog2(NumRows) : 1;

  // RESET
  // The initial value is formal-only. It holds reset in the first cycle and never again.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // DESIGN
  logic [NumRows-1:0] claim;
  logic               start_want;
  logic               start_short;
  logic               start_req;
  logic [   LenW-1:0] start_len;
  logic               link_req;
  logic               disc_req;
  logic [RowIdxW-1:0] row;
  logic               first;
  logic               last;
  logic [   LenW-1:0] left;
  logic               idle;
  logic               owned;
  logic               reset_disc;
  logic               port_reset_cnt;
  logic               drain_cnt;

  okr_out_vc_alloc #(
      .NumRows(NumRows),
      .AvailW (AvailW)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_vis_i     (start_vis_i),
      .start_len_i     (start_len_i),
      .flit_rdy_i      (flit_rdy_i),
      .claim_o         (claim),
      .active_i        (active_i),
      .link_fall_i     (link_fall_i),
      .port_reset_i    (port_reset_i),
      .drain_i         (drain_i),
      .hold_i          (hold_i),
      .hdr_queued_i    (hdr_queued_i),
      .kill_i          (kill_i),
      .avail_i         (avail_i),
      .reserve_i       (reserve_i),
      .shared_ok_i     (shared_ok_i),
      .start_want_o    (start_want),
      .start_short_o   (start_short),
      .start_req_o     (start_req),
      .start_len_o     (start_len),
      .start_grant_i   (start_grant_i),
      .link_req_o      (link_req),
      .disc_req_o      (disc_req),
      .row_o           (row),
      .first_o         (first),
      .last_o          (last),
      .left_o          (left),
      .link_grant_i    (link_grant_i),
      .disc_grant_i    (disc_grant_i),
      .idle_o          (idle),
      .owned_o         (owned),
      .reset_disc_o    (reset_disc),
      .port_reset_cnt_o(port_reset_cnt),
      .drain_cnt_o     (drain_cnt)
  );

  // ASSUMPTIONS
  // A visible start has 1 to 9 flits. Grants follow requests, the link falls only outside
  // an active session, and everything else the tx queue and the watchdog drive is free.
  logic [NumRows-1:0] len_ok;

  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      len_ok[r] = !start_vis_i[r] || (start_len_i[r] != '0 && 32'(start_len_i[r]) <= MaxPktFlits);
    end
  end

  len_m: assume property (@(posedge clk_i) len_ok == '1);
  start_grant_m: assume property (@(posedge clk_i) !start_grant_i || start_req);
  link_grant_m: assume property (@(posedge clk_i) !link_grant_i || link_req);
  disc_grant_m: assume property (@(posedge clk_i) !disc_grant_i || disc_req);
  fall_m: assume property (@(posedge clk_i) !link_fall_i || !active_i);

  // CLAIM ORDER MODEL
  // The packets claimed and not yet read to their tail, oldest first: source row, flits
  // left and whether a flit has gone to the link.
  typedef struct packed {
    logic [RowIdxW-1:0] row;
    logic [LenW-1:0]    left;
    logic               linked;
  } entry_t;

  entry_t [1:0] entry_q;
  entry_t [1:0] entry_d;
  logic   [1:0] count_q;
  logic   [1:0] count_d;
  logic         read;
  logic         pushed;
  entry_t       push;

  assign read = link_grant_i || disc_grant_i;

  always_comb begin
    push   = '0;
    pushed = 1'b0;
    for (int r = 0; r < NumRows; r++) begin
      if (claim[r]) begin
        pushed      = 1'b1;
        push.row    = RowIdxW'(r);
        push.left   = start_len_i[r];
        push.linked = 1'b0;
      end
    end

    entry_d = entry_q;
    count_d = count_q;
    if (read && count_q != '0) begin
      entry_d[0].left   = entry_q[0].left - 1'b1;
      entry_d[0].linked = entry_q[0].linked || link_grant_i;
      if (entry_q[0].left == LenW'(1)) begin
        entry_d[0] = entry_q[1];
        entry_d[1] = '0;
        count_d    = count_q - 1'b1;
      end
    end
    if (pushed) begin
      entry_d[count_d[0]] = push;
      count_d             = count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      count_q <= '0;
    end else begin
      entry_q <= entry_d;
      count_q <= count_d;
    end
  end

  // PROPERTIES
  // Every read takes the next flit of the oldest claimed packet, from its own row, with its
  // tail last and its first mark on the first flit sent to the link. So a packet holds the
  // VC from its first flit to its tail, and no two packets interleave on it.
  logic in_packet;

  assign in_packet = count_q != '0 && row == entry_q[0].row && left == entry_q[0].left
      && last == (entry_q[0].left == LenW'(1));

  read_in_packet_p: assert property (@(posedge clk_i) !rst_ni || !read || in_packet);
  first_mark_p:
  assert property (@(posedge clk_i) !rst_ni || !link_grant_i || first == !entry_q[0].linked);
  two_claims_p: assert property (@(posedge clk_i) !rst_ni || count_d <= 2'd2);

  // HELPERS
  // The head and the next slot hold the oldest two claims.
  logic head_ok;
  logic next_ok;

  assign head_ok = u_dut.head_q.valid == (count_q != '0)
      && (count_q == '0
          || (u_dut.head_q.row == entry_q[0].row && u_dut.head_q.left == entry_q[0].left
              && u_dut.head_q.issued == entry_q[0].linked && entry_q[0].left != '0
              && 32'(entry_q[0].left) <= MaxPktFlits));
  assign next_ok = u_dut.next_q.valid == (count_q == 2'd2)
      && (count_q != 2'd2
          || (u_dut.next_q.row == entry_q[1].row && u_dut.next_q.len == entry_q[1].left
              && !entry_q[1].linked && entry_q[1].left != '0
              && 32'(entry_q[1].left) <= MaxPktFlits));

  head_h: assert property (@(posedge clk_i) !rst_ni || head_ok);
  next_h: assert property (@(posedge clk_i) !rst_ni || next_ok);
  disc_h:
  assert property (@(posedge clk_i) !rst_ni || !u_dut.head_q.valid || !u_dut.head_q.disc
                   || !u_dut.head_q.started);

  // Packets follow each other on the VC. This shows the assumptions leave room for traffic.
  handover_c:
  cover property (@(posedge clk_i) rst_ni && read && last && count_q == 2'd2
                  && u_dut.next_q.started);

endmodule
