// Owner, credit start and read sequencing of one output VC.
module okr_out_vc_alloc #(
    parameter  int unsigned NumRows = 8,
    parameter  int unsigned AvailW  = 10,
    localparam int unsigned RowIdxW = (NumRows > 1) ? $clog2(NumRows) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumRows-1:0] start_vis_i,
    input logic [NumRows-1:0][okr_pkg::LenW-1:0] start_len_i,
    input logic [NumRows-1:0] flit_rdy_i,
    output logic [NumRows-1:0] claim_o,
    input logic active_i,  // session up, no port reset
    input logic link_fall_i,
    input logic port_reset_i,
    input logic drain_i,
    input logic hold_i,  // the tx queue replays a packet, no start here
    input logic hdr_queued_i,  // a first flit of this VC is read and not yet sent
    input logic kill_i,  // the tx queue dropped a first flit of this VC that was not sent
    input logic [AvailW-1:0] avail_i,
    input logic [AvailW-1:0] reserve_i,
    input logic shared_ok_i,  // this VC may take shared credits
    output logic start_want_o,
    output logic start_short_o,  // the candidate does not fit the credits left
    output logic start_fit_o,  // the candidate fits the credits, whatever holds its start
    output logic start_blocked_o,  // the candidate does not fit, whatever holds its start
    output logic start_req_o,
    output logic [okr_pkg::LenW-1:0] start_len_o,
    input logic start_grant_i,
    output logic link_req_o,
    output logic disc_req_o,
    output logic [RowIdxW-1:0] row_o,
    output logic first_o,
    output logic last_o,
    output logic [okr_pkg::LenW-1:0] left_o,
    input logic link_grant_i,
    input logic disc_grant_i,
    output logic idle_o,
    output logic owned_o,
    output logic reset_disc_o,  // a discard begun in port reset has not reached its tail
    output logic port_reset_cnt_o,
    output logic drain_cnt_o
);

  import okr_pkg::*;

  `include "okr_assert.svh"

  // The head packet owns the VC. The next one is claimed behind a started head.
  typedef struct packed {
    logic               valid;
    logic [RowIdxW-1:0] row;
    logic [LenW-1:0]    left;      // flits still to read
    logic               started;   // downstream credits taken
    logic               issued;    // a flit went to the tx queue
    logic               disc;      // rest is read out and dropped
    logic               by_reset;  // owned while port reset was set
  } head_t;

  typedef struct packed {
    logic               valid;
    logic [RowIdxW-1:0] row;
    logic [LenW-1:0]    len;
    logic               started;
  } next_t;

  typedef enum logic [1:0] {
    CandHead    = 2'd0,
    CandNext    = 2'd1,
    CandNewHead = 2'd2,
    CandNewNext = 2'd3
  } cand_e;

  head_t head_q;
  head_t head_c;
  head_t head_d;
  next_t next_q;
  next_t next_c;
  next_t next_d;

  // SESSION, PORT RESET AND DRAIN
  // Port reset turns the head into a discard even after it started. At link-down a head
  // whose first flit was sent is cut, and the tx queue counts it. A head whose first flit
  // still waits in the tx queue keeps its start, because the queue starts it again against
  // the new session's credits. A head with nothing read gives its credits back to the old
  // session. A packet counts at port reset here only if the tx queue holds none of it.
  logic  conv_port_reset;
  logic  conv_drain;

  always_comb begin
    head_c          = head_q;
    next_c          = next_q;
    conv_port_reset = 1'b0;
    conv_drain      = 1'b0;
    if (head_q.valid && !head_q.disc) begin
      if (port_reset_i) begin
        head_c.disc     = 1'b1;
        head_c.started  = 1'b0;
        conv_port_reset = !head_q.issued;
      end else if (head_q.issued && (kill_i || (link_fall_i && !hdr_queued_i))) begin
        head_c.disc    = 1'b1;
        head_c.started = 1'b0;
      end else if (link_fall_i && !head_q.issued) begin
        head_c.started = 1'b0;
      end else if (drain_i && !head_q.started) begin
        head_c.disc = 1'b1;
        conv_drain  = 1'b1;
      end
    end
    if (head_q.valid && port_reset_i) begin
      head_c.by_reset = 1'b1;
    end
    if (link_fall_i || port_reset_i) begin
      next_c.started = 1'b0;
    end
  end

  // CLAIM
  logic               room_head;
  logic               room_next;
  logic               can_claim;
  logic [NumRows-1:0] pick;
  logic               pick_valid;
  logic [RowIdxW-1:0] pick_row;
  logic [   LenW-1:0] pick_len;

  assign room_head = !head_q.valid;
  assign room_next = head_q.valid && (head_c.started || head_c.disc) && !next_q.valid;
  assign can_claim = !drain_i && (room_head || room_next);

  okr_rr_arb #(
      .N(NumRows)
  ) u_claim_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (start_vis_i & {NumRows{can_claim}}),
      .advance_i(1'b1),
      .grant_o  (pick),
      .valid_o  (pick_valid)
  );

  always_comb begin
    pick_row = '0;
    pick_len = '0;
    for (int r = 0; r < NumRows; r++) begin
      if (pick[r]) begin
        pick_row = RowIdxW'(r);
        pick_len = start_len_i[r];
      end
    end
  end

  assign claim_o = pick;

  // START CANDIDATE
  // A packet behind the head may start once the head's tail is the next flit, so the
  // VC changes hands with no idle cycle.
  logic             cand_valid;
  cand_e            cand_sel;
  logic  [LenW-1:0] cand_len;
  logic             head_at_tail;
  logic             start;

  assign head_at_tail = head_c.valid && head_c.started && (head_c.left == LenW'(1));

  always_comb begin
    cand_valid = 1'b0;
    cand_sel   = CandHead;
    cand_len   = '0;
    if (head_c.valid && !head_c.started && !head_c.disc) begin
      cand_valid = 1'b1;
      cand_sel   = CandHead;
      cand_len   = head_c.left;
    end else if (head_at_tail && next_c.valid && !next_c.started) begin
      cand_valid = 1'b1;
      cand_sel   = CandNext;
      cand_len   = next_c.len;
    end else if (room_head && pick_valid) begin
      cand_valid = 1'b1;
      cand_sel   = CandNewHead;
      cand_len   = pick_len;
    end else if (room_next && head_at_tail && pick_valid) begin
      cand_valid = 1'b1;
      cand_sel   = CandNewNext;
      cand_len   = pick_len;
    end
  end

  // While another VC waits for the shared pool, this one starts only within its reserve.
  logic want;
  logic fits_all;
  logic fits_reserve;

  assign want            = cand_valid && active_i && !drain_i && !hold_i;
  assign fits_all        = AvailW'(cand_len) <= avail_i;
  assign fits_reserve    = AvailW'(cand_len) <= reserve_i;
  assign start_want_o    = want;
  assign start_short_o   = want && !fits_all;
  assign start_fit_o     = cand_valid && active_i && !drain_i && fits_all;
  assign start_req_o     = want && (fits_reserve || (shared_ok_i && fits_all));
  assign start_len_o     = cand_len;
  assign start           = start_req_o && start_grant_i;

  // For the watchdog, which ignores what the port holds
  assign start_blocked_o = cand_valid && active_i && !drain_i && !fits_all;

  // NEXT STATE
  logic read;

  assign read = link_grant_i || disc_grant_i;

  always_comb begin
    head_d = head_c;
    next_d = next_c;

    if (pick_valid) begin
      if (room_head) begin
        head_d.valid    = 1'b1;
        head_d.row      = pick_row;
        head_d.left     = pick_len;
        head_d.started  = start && (cand_sel == CandNewHead);
        head_d.issued   = 1'b0;
        head_d.disc     = 1'b0;
        head_d.by_reset = 1'b0;
      end else begin
        next_d.valid   = 1'b1;
        next_d.row     = pick_row;
        next_d.len     = pick_len;
        next_d.started = start && (cand_sel == CandNewNext);
      end
    end
    if (start && (cand_sel == CandHead)) begin
      head_d.started = 1'b1;
    end
    if (start && (cand_sel == CandNext)) begin
      next_d.started = 1'b1;
    end

    if (read) begin
      if (head_c.left == LenW'(1)) begin
        head_d.valid    = next_d.valid;
        head_d.row      = next_d.row;
        head_d.left     = next_d.len;
        head_d.started  = next_d.started;
        head_d.issued   = 1'b0;
        head_d.disc     = 1'b0;
        head_d.by_reset = 1'b0;
        next_d          = '0;
      end else begin
        head_d.left   = head_c.left - 1'b1;
        head_d.issued = head_c.issued || link_grant_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      next_q <= '0;
    end else begin
      head_q <= head_d;
      next_q <= next_d;
    end
  end

  // READ REQUESTS
  assign row_o            = head_q.row;
  assign first_o          = !head_q.issued;
  assign last_o           = (head_q.left == LenW'(1));
  assign left_o           = head_q.left;
  assign link_req_o       = head_q.valid && head_q.started && active_i && flit_rdy_i[head_q.row];
  assign disc_req_o       = head_q.valid && head_q.disc && flit_rdy_i[head_q.row];

  // STATUS AND EVENTS
  assign idle_o           = !head_q.valid && !next_q.valid;
  assign owned_o          = head_q.valid;
  assign reset_disc_o     = head_q.valid && head_q.disc && head_q.by_reset;
  assign port_reset_cnt_o = conv_port_reset;
  assign drain_cnt_o      = conv_drain;

  // ASSERTIONS
  // Link-down can leave a claimed packet behind a head that has lost its start.
  `OKR_ASSERT(next_behind_head_a, next_q.valid |-> head_q.valid)
  `OKR_ASSERT(next_start_a, next_q.valid && next_q.started |-> head_q.started && last_o)
  `OKR_ASSERT(disc_unstarted_a, head_q.disc |-> !head_q.started)
  `OKR_ASSERT(head_left_a, head_q.valid |-> head_q.left != '0)
  `OKR_ASSERT(link_grant_req_a, link_grant_i |-> link_req_o)
  `OKR_ASSERT(disc_grant_req_a, disc_grant_i |-> disc_req_o)
  `OKR_ASSERT(start_grant_req_a, start_grant_i |-> start_req_o)
  `OKR_ASSERT(claim_onehot_a, $onehot0(claim_o))
  `OKR_ASSERT(issued_started_a, head_q.valid && head_q.issued && !head_q.disc |-> head_q.started)
  `OKR_ASSERT(hold_no_start_a, hold_i |-> !start_req_o)
  `OKR_ASSERT(by_reset_disc_a, head_q.valid && head_q.by_reset |-> head_q.disc)
  `OKR_ASSERT(reserve_in_avail_a, active_i |-> reserve_i <= avail_i)

  // No interleaving within the VC
  `OKR_ASSERT(read_in_packet_a,
              (link_grant_i || disc_grant_i) && !last_o |=> head_q.valid && row_o == $past(row_o)
              && left_o == $past(left_o) - 1'b1)
  `OKR_ASSERT(first_once_a, link_grant_i && !last_o |=> !first_o)
  `OKR_ASSERT(claim_room_a, (|claim_o) |-> !next_q.valid)

`ifndef OKR_NO_ASSERT
  // CLAIM WAIT BOUND
  // The count holds through cycles in which the VC cannot take a claim, which pass_bound_a of
  // u_claim_arb cannot do because its request drops in them.
  localparam int unsigned ClaimW = $clog2(NumRows + 1);

  logic [NumRows-1:0][ClaimW-1:0] claim_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_wait_q <= '0;
    end else begin
      for (int r = 0; r < NumRows; r++) begin
        if (!start_vis_i[r] || claim_o[r]) begin
          claim_wait_q[r] <= '0;
        end else if (can_claim && claim_wait_q[r] != ClaimW'(NumRows)) begin
          claim_wait_q[r] <= claim_wait_q[r] + 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < NumRows; r++) begin : gen_claim_checks
    `OKR_ASSERT(claim_bound_a, 32'(claim_wait_q[r]) < NumRows)
  end
`endif

endmodule
