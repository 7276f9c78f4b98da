// Output register of one port and the flits read for the link but not yet sent.
module okr_tx_queue (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic push_live_i,  // started in the current session
    input logic [okr_pkg::VcW-1:0] push_vc_i,
    input logic push_first_i,
    input logic push_last_i,
    input logic [okr_pkg::LenW-1:0] push_len_i,  // packet length, on first flits
    input logic [okr_pkg::FlitW-1:0] push_data_i,
    input logic link_up_i,  // raw
    input logic port_reset_i,
    input logic active_i,  // session up, no port reset
    input logic [okr_pkg::NumVcs-1:0] drain_i,
    output logic replay_req_o,
    output logic [okr_pkg::VcW-1:0] replay_vc_o,
    output logic [okr_pkg::LenW-1:0] replay_len_o,
    input logic replay_grant_i,
    output logic room_o,  // a read may be issued
    output logic hold_o,  // a flit waits for a new start
    output logic [okr_pkg::NumVcs-1:0] held_o,
    output logic [okr_pkg::NumVcs-1:0] hdr_queued_o,
    output logic [okr_pkg::NumVcs-1:0] kill_o,
    output okr_pkg::link_flit_t tx_flit_o,
    output logic sent_o,
    output logic sent_last_o,
    output logic [okr_pkg::VcW:0] cut_link_down_o,
    output logic [okr_pkg::VcW:0] cut_port_reset_o,
    output logic drop_drain_o,
    output logic drop_port_reset_o,
    output logic busy_o
);

  import okr_pkg::*;

  `include "okr_assert.svh"

  // Three entries hold every flit in flight when the link drops: the one in the output
  // register, the one read the cycle before and the one read in that cycle.
  localparam int unsigned Depth = 3;
  localparam int unsigned CountW = 2;

  typedef struct packed {
    logic            valid;
    logic            live;   // its packet holds credits of the current session
    logic [VcW-1:0]  vc;
    logic            first;
    logic            last;
    logic [LenW-1:0] len;
  } entry_t;

  entry_t [ Depth-1:0] entry_q;
  entry_t [ Depth-1:0] entry_d;
  logic   [ FlitW-1:0] data_q                                                   [Depth];
  logic   [NumVcs-1:0] opened_q;  // first flit sent, last flit not yet
  logic   [NumVcs-1:0] opened_d;
  logic   [NumVcs-1:0] cut_q;  // drop flits of the VC up to its next first flit
  logic   [NumVcs-1:0] cut_d;
  logic   [CountW-1:0] count;
  logic                link_ok;
  entry_t              head;

  assign link_ok = link_up_i && !port_reset_i;
  assign head    = entry_q[0];

  always_comb begin
    count = '0;
    for (int i = 0; i < Depth; i++) begin
      count = count + CountW'(entry_q[i].valid);
    end
  end

  // HEAD OF THE QUEUE
  // A live head is shown at the pins, and it is sent in a cycle with link_up_i high. The
  // link layer ignores a head shown in the first cycle of link-down, so it stays and loses
  // its live mark like every other entry. A flit of a cut packet is dropped, and a first
  // flit that waits for a new start is dropped whole by drain or port reset.
  logic show_q;  // head valid and live, the registered tx valid
  logic send;
  logic drop_cut;
  logic drop_kept;
  logic pop;

  assign send = show_q && link_up_i;
  assign drop_cut = head.valid && !head.first && cut_q[head.vc];
  assign drop_kept = head.valid && head.first && !head.live && (port_reset_i || drain_i[head.vc]);
  assign pop = send || drop_cut || drop_kept;

  assign replay_req_o = head.valid && head.first && !head.live && active_i && !drain_i[head.vc];
  assign replay_vc_o = head.vc;
  assign replay_len_o = head.len;

  // REPLAY START
  // A granted start covers the head's packet, so its flits behind the head go live too.
  logic [Depth-1:0] mark;

  always_comb begin
    logic open;
    mark = '0;
    open = 1'b0;
    if (replay_grant_i) begin
      mark[0] = 1'b1;
      open    = !head.last;
      for (int i = 1; i < Depth; i++) begin
        if (entry_q[i].valid && (entry_q[i].vc == head.vc)) begin
          mark[i] = open && !entry_q[i].first;
          open    = open && !entry_q[i].first && !entry_q[i].last;
        end
      end
    end
  end

  // SHIFT
  // Entry 0 is the output register. Every flit of the old session loses its start in a
  // cycle with link_up_i low or port reset set.
  entry_t [Depth-1:0] entry_now;
  entry_t             entry_new;
  logic   [Depth-1:0] take_new;
  logic   [Depth-1:0] take_next;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      entry_now[i]      = entry_q[i];
      entry_now[i].live = (entry_q[i].live || mark[i]) && link_ok;
    end
    entry_new.valid = push_i;
    entry_new.live  = push_live_i && link_ok;
    entry_new.vc    = push_vc_i;
    entry_new.first = push_first_i;
    entry_new.last  = push_last_i;
    entry_new.len   = push_len_i;

    for (int i = 0; i < Depth; i++) begin
      entry_d[i]   = '0;
      take_new[i]  = 1'b0;
      take_next[i] = 1'b0;
      if (pop) begin
        if (i + 1 < Depth && entry_q[(i+1)%Depth].valid) begin
          entry_d[i]   = entry_now[(i+1)%Depth];
          take_next[i] = 1'b1;
        end else if (push_i && (CountW'(i + 1) == count)) begin
          entry_d[i]  = entry_new;
          take_new[i] = 1'b1;
        end
      end else begin
        if (entry_q[i].valid) begin
          entry_d[i] = entry_now[i];
        end else if (push_i && (CountW'(i) == count)) begin
          entry_d[i]  = entry_new;
          take_new[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      show_q  <= 1'b0;
    end else begin
      entry_q <= entry_d;
      show_q  <= entry_d[0].valid && entry_d[0].live;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (take_new[i]) begin
        data_q[i] <= push_data_i;
      end else if (take_next[i]) begin
        data_q[i] <= data_q[(i+1)%Depth];
      end
    end
  end

  // PACKETS OPEN AT THE PINS
  // A packet open at the pins when the link drops or port reset is set is cut, counted
  // here once, and the rest of it is dropped. The head can still leave in the first cycle
  // of port reset, so that cycle's flit is taken into account before the cut.
  logic [NumVcs-1:0] opened_now;

  always_comb begin
    opened_now = opened_q;
    cut_d      = cut_q;
    if (send && head.last) begin
      opened_now[head.vc] = 1'b0;
    end else if (send && head.first) begin
      opened_now[head.vc] = 1'b1;
    end
    if (send && head.first) begin
      cut_d[head.vc] = 1'b0;
    end
    if (drop_kept) begin
      cut_d[head.vc] = 1'b1;
    end
    opened_d = opened_now;
    if (!link_ok) begin
      cut_d    = cut_d | opened_now;
      opened_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q <= '0;
      cut_q    <= '0;
    end else begin
      opened_q <= opened_d;
      cut_q    <= cut_d;
    end
  end

  always_comb begin
    cut_link_down_o  = '0;
    cut_port_reset_o = '0;
    if (!link_up_i) begin
      cut_link_down_o = (VcW + 1)'($countones(opened_now));
    end else if (port_reset_i) begin
      cut_port_reset_o = (VcW + 1)'($countones(opened_now));
    end
  end

  assign drop_drain_o      = drop_kept && !port_reset_i;
  assign drop_port_reset_o = drop_kept && port_reset_i;

  // FLITS IN FLIGHT PER VC
  logic [NumVcs-1:0] first_behind;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      first_behind[v] = push_i && push_first_i && (push_vc_i == VcW'(v));
      held_o[v]       = push_i && !push_live_i && (push_vc_i == VcW'(v));
      for (int i = 1; i < Depth; i++) begin
        first_behind[v] |= entry_q[i].valid && entry_q[i].first && (entry_q[i].vc == VcW'(v));
      end
      for (int i = 0; i < Depth; i++) begin
        held_o[v] |= entry_q[i].valid && !entry_q[i].live && (entry_q[i].vc == VcW'(v));
      end
      hdr_queued_o[v] = first_behind[v] || (head.valid && head.first && (head.vc == VcW'(v)));
      kill_o[v]       = drop_kept && (head.vc == VcW'(v)) && !first_behind[v];
    end
  end

  assign hold_o           = |held_o;
  assign room_o           = !entry_q[1].valid;
  assign busy_o           = port_reset_i && (head.valid || push_i);

  // PINS
  assign tx_flit_o.valid  = show_q;
  assign tx_flit_o.first  = head.first;
  assign tx_flit_o.last   = head.last;
  assign tx_flit_o.vc     = head.vc;
  assign tx_flit_o.poison = 1'b0;
  assign tx_flit_o.data   = data_q[0];
  assign sent_o           = send;
  assign sent_last_o      = send && head.last;

  // ASSERTIONS
  `OKR_ASSERT(no_overflow_a, push_i |-> !entry_q[Depth-1].valid || pop)
  `OKR_ASSERT(compact_a, entry_q[1].valid |-> entry_q[0].valid)
  `OKR_ASSERT(compact_last_a, entry_q[Depth-1].valid |-> entry_q[1].valid)
  `OKR_ASSERT(show_head_a, show_q == (head.valid && head.live))
  `OKR_ASSERT(show_past_link_a, show_q |-> $past(link_up_i) && !$past(port_reset_i))
  `OKR_ASSERT(send_link_up_a, send |-> link_up_i)
  `OKR_ASSERT(cut_not_live_a, drop_cut |-> !head.live)
  `OKR_ASSERT(head_not_stuck_a, head.valid && !head.first && !head.live |-> cut_q[head.vc])
  `OKR_ASSERT(replay_no_push_a, replay_grant_i |-> replay_req_o && !push_i)
  `OKR_ASSERT(opened_first_a, send && opened_q[head.vc] |-> !head.first)
  `OKR_ASSERT(closed_not_first_a, send && !opened_q[head.vc] |-> head.first)
  `OKR_ASSERT_KNOWN(valid_known_a, tx_flit_o.valid)

  `OKR_COVER(replay_c, replay_grant_i)
  `OKR_COVER(replay_behind_c, replay_grant_i && mark[1])
  `OKR_COVER(drop_cut_c, drop_cut)
  `OKR_COVER(drop_kept_c, drop_kept)
  `OKR_COVER(kill_c, |kill_o)
  `OKR_COVER(full_c, entry_q[Depth-1].valid)
  `OKR_COVER(shown_not_sent_c, show_q && !link_up_i)
  `OKR_COVER(sent_in_port_reset_c, send && port_reset_i)

endmodule
