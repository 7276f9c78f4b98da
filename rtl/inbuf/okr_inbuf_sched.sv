// Packet-granular scheduler of the input buffer toward the row bus.
module okr_inbuf_sched
  import okr_pkg::*;
#(
    parameter int unsigned NumCols = 8,
    localparam int unsigned ColIdxW = $clog2(NumCols),
    localparam int unsigned QueueCount = NumVcs * NumCols,
    localparam int unsigned QueueIdxW = VcW + ColIdxW
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Released chain, one per cycle
    input  logic                       append_i,
    input  logic       [QueueIdxW-1:0] append_queue_i,
    input  logic       [    SlotW-1:0] append_head_i,
    input  logic       [    SlotW-1:0] append_tail_i,
    // Read stage
    input  logic                       yield_i,         // the write takes the read's bank
    input  logic       [    SlotW-1:0] rd_next_i,       // next pointer of rd_slot_o
    input  logic                       rd_last_i,       // rd_slot_o ends its packet
    output logic                       rd_valid_o,
    output logic       [    SlotW-1:0] rd_slot_o,
    output logic       [QueueIdxW-1:0] rd_queue_o,
    output logic                       rd_first_o,
    // Next-pointer write that joins a chain to a queue
    output logic                       link_valid_o,
    output logic       [    SlotW-1:0] link_slot_o,
    output logic       [    SlotW-1:0] link_next_o,
    // Row-buffer credits by output column, raw
    input  vc_credit_t [  MaxCols-1:0] row_credit_i,
    output logic                       busy_o
);

  `include "okr_assert.svh"

  // QUEUE STATE
  // The queue of the flit in the read register is checked out. Its head, empty and mid
  // flags are stale and are written back when the scheduler leaves it.
  logic [QueueCount-1:0] empty_q;
  logic [QueueCount-1:0] mid_q;  // head is inside a packet
  logic [QueueCount-1:0][SlotW-1:0] head_q;
  logic [QueueCount-1:0][SlotW-1:0] tail_q;
  logic [QueueCount-1:0][VcDepthW-1:0] credit_q;
  vc_credit_t [NumCols-1:0] row_credit_q;

  // READ REGISTER
  logic rd_valid_q;
  logic [SlotW-1:0] rd_slot_q;
  logic [QueueIdxW-1:0] rd_queue_q;
  logic rd_first_q;

  assign rd_valid_o = rd_valid_q;
  assign rd_slot_o  = rd_slot_q;
  assign rd_queue_o = rd_queue_q;
  assign rd_first_o = rd_first_q;

  // CONTINUATION OF THE CURRENT QUEUE
  // When the last slot of the current queue is read in the cycle a chain joins it, the
  // next slot comes from the chain, because the next pointer of that slot is not written.
  logic read_go;
  logic cur_at_tail;
  logic append_cur;
  logic append_checked;
  logic cont_valid;
  logic [SlotW-1:0] cont_slot;
  logic [QueueCount-1:0] credit_ok;
  logic stay;

  assign read_go = rd_valid_q && !yield_i;
  assign cur_at_tail = rd_slot_q == tail_q[rd_queue_q];
  assign append_checked = rd_valid_q && append_queue_i == rd_queue_q;
  assign append_cur = append_i && append_checked;
  assign cont_valid = !cur_at_tail || append_cur;
  assign cont_slot = cur_at_tail ? append_head_i : rd_next_i;

  always_comb begin
    for (int q = 0; q < QueueCount; q++) begin
      credit_ok[q] = credit_q[q] != '0;
    end
  end

  // The next issue is chosen as if the read goes ahead. A yield only holds the state, so
  // the late write-bank decision stays out of the arbitration path.
  assign stay = rd_valid_q && !rd_last_i && credit_ok[rd_queue_q];

  // QUEUE ARBITRATION
  // The grant is taken at packet boundaries, when idle, and when the current packet has
  // run out of credit. The current queue competes with its continuation. Its request
  // does not depend on the packet end, which only selects the result.
  logic pick;
  logic [QueueCount-1:0] req;
  logic [QueueCount-1:0] grant;
  logic grant_valid;
  logic [QueueIdxW-1:0] grant_queue;
  logic grant_cur;

  always_comb begin
    for (int q = 0; q < QueueCount; q++) begin
      req[q] = !empty_q[q] && credit_ok[q];
    end
    if (rd_valid_q) begin
      req[rd_queue_q] = !cur_at_tail && credit_ok[rd_queue_q];
    end
  end

  okr_rr_arb #(
      .N(QueueCount)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .advance_i(!yield_i && !stay),
      .grant_o  (grant),
      .valid_o  (grant_valid)
  );

  always_comb begin
    grant_queue = '0;
    for (int q = 0; q < QueueCount; q++) begin
      if (grant[q]) begin
        grant_queue = QueueIdxW'(q);
      end
    end
  end

  assign grant_cur = rd_valid_q && grant_queue == rd_queue_q;
  assign pick = !stay && grant_valid;

  // RELEASE BYPASS
  // A chain released into an idle scheduler is issued in its release cycle. This also
  // covers a chain that joins the current queue as its last slot is read, which keeps
  // the release input out of the arbiter's requests.
  logic fast;
  logic fast_cur;

  assign fast_cur = append_cur && cur_at_tail && rd_last_i;
  assign fast = !stay && !grant_valid && append_i && credit_ok[append_queue_i]
      && (append_checked ? fast_cur : empty_q[append_queue_i]);

  // ISSUE
  logic issue;
  logic [QueueIdxW-1:0] issue_queue;
  logic [SlotW-1:0] issue_slot;
  logic issue_first;
  logic next_cur;
  logic leave;

  assign issue = stay || pick || fast;

  always_comb begin
    issue_queue = rd_queue_q;
    issue_slot  = cont_slot;
    issue_first = 1'b0;
    if (!stay) begin
      if (grant_valid && grant_cur) begin
        issue_first = 1'b1;
      end else if (grant_valid) begin
        issue_queue = grant_queue;
        issue_slot  = head_q[grant_queue];
        issue_first = !mid_q[grant_queue];
      end else begin
        issue_queue = append_queue_i;
        issue_slot  = append_head_i;
        issue_first = 1'b1;
      end
    end
  end

  assign next_cur = stay || (pick && grant_cur) || (fast && fast_cur);
  assign leave = read_go && !next_cur;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_slot_q  <= '0;
      rd_queue_q <= '0;
      rd_first_q <= 1'b0;
    end else if (!yield_i) begin
      rd_valid_q <= issue;
      if (issue) begin
        rd_slot_q  <= issue_slot;
        rd_queue_q <= issue_queue;
        rd_first_q <= issue_first;
      end
    end
  end

  // APPEND AND WRITE-BACK
  assign link_valid_o = append_i
      && (append_checked ? !(cur_at_tail && read_go) : !empty_q[append_queue_i]);
  assign link_slot_o = tail_q[append_queue_i];
  assign link_next_o = append_head_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= '1;
      mid_q   <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      for (int q = 0; q < QueueCount; q++) begin
        if (append_i && append_queue_i == QueueIdxW'(q)) begin
          tail_q[q] <= append_tail_i;
          if (!append_checked && empty_q[q]) begin
            head_q[q]  <= append_head_i;
            empty_q[q] <= 1'b0;
            mid_q[q]   <= 1'b0;
          end
        end
        if (leave && rd_queue_q == QueueIdxW'(q)) begin
          head_q[q]  <= cont_slot;
          empty_q[q] <= !cont_valid;
          mid_q[q]   <= !rd_last_i;
        end
      end
    end
  end

  assign busy_o = rd_valid_q || !(&empty_q);

  // ROW CREDITS
  // Credits are taken at issue and come back from the row buffer at the grant that
  // empties the entry.
  logic [QueueCount-1:0] credit_ret;
  logic [QueueCount-1:0] credit_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_credit_q <= '0;
    end else begin
      row_credit_q <= row_credit_i[NumCols-1:0];
    end
  end

  always_comb begin
    for (int q = 0; q < QueueCount; q++) begin
      credit_ret[q] = row_credit_q[q%NumCols].valid
          && row_credit_q[q%NumCols].vc == VcW'(q / NumCols);
      credit_take[q] = !yield_i && ((pick && grant[q]) || (stay && rd_queue_q == QueueIdxW'(q))
          || (fast && append_queue_i == QueueIdxW'(q)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < QueueCount; q++) begin
        credit_q[q] <= VcDepthW'(VcDepth);
      end
    end else begin
      for (int q = 0; q < QueueCount; q++) begin
        credit_q[q] <= credit_q[q] + VcDepthW'(credit_ret[q]) - VcDepthW'(credit_take[q]);
      end
    end
  end

  // ASSERTIONS
  logic [QueueCount-1:0] credit_high;
  logic [QueueCount-1:0] credit_over;
  logic [QueueCount-1:0] credit_under;

  always_comb begin
    for (int q = 0; q < QueueCount; q++) begin
      credit_high[q]  = credit_q[q] > VcDepthW'(VcDepth);
      credit_over[q]  = credit_ret[q] && !credit_take[q] && credit_q[q] == VcDepthW'(VcDepth);
      credit_under[q] = credit_take[q] && !credit_ret[q] && credit_q[q] == '0;
    end
  end

  if (NumCols < 2 || NumCols > MaxCols || NumCols != (1 << ColIdxW)) begin : gen_cols_check
    $error("okr_inbuf_sched: NumCols must be a power of two from 2 to MaxCols");
  end

  if (NumCols < MaxCols) begin : gen_unused_cols
    for (genvar c = NumCols; c < MaxCols; c++) begin : gen_col
      `OKR_ASSERT(no_credit_a, !row_credit_i[c].valid)
    end
  end

  `OKR_ASSERT(credit_max_a, credit_high == '0)
  `OKR_ASSERT(credit_overflow_a, credit_over == '0)
  `OKR_ASSERT(credit_underflow_a, credit_under == '0)
  `OKR_ASSERT(issue_has_credit_a, issue |-> credit_ok[issue_queue])
  `OKR_ASSERT(take_matches_issue_a,
              credit_take == (issue && !yield_i ? QueueCount'(1) << issue_queue : '0))
  `OKR_ASSERT(yield_needs_read_a, yield_i |-> rd_valid_q)
  `OKR_ASSERT(stay_has_slot_a, stay |-> cont_valid)
  `OKR_ASSERT(leave_mid_has_slot_a, leave && !rd_last_i |-> cont_valid)
  `OKR_ASSERT(grant_cur_only_at_end_a, pick && grant_cur |-> rd_last_i)
  `OKR_ASSERT_KNOWN(rd_valid_known_a, rd_valid_o)

`ifndef OKR_NO_ASSERT
  // WAIT BOUND IN CYCLES
  // Each of the QueueCount - 1 picks that may pass a waiting queue reads at most one packet,
  // and the packet in the read register may still have MaxPktFlits - 1 flits to go.
  localparam int unsigned WaitBound = MaxPktFlits * QueueCount;
  localparam int unsigned WaitW = $clog2(WaitBound + 1);

  logic [QueueCount-1:0][WaitW-1:0] wait_q;

  // A yield cycle holds the count, because the scheduler holds its state then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int q = 0; q < QueueCount; q++) begin
        if (!req[q] || credit_take[q]) begin
          wait_q[q] <= '0;
        end else if (!yield_i && wait_q[q] != WaitW'(WaitBound)) begin
          wait_q[q] <= wait_q[q] + 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < QueueCount; q++) begin : gen_wait_checks
    `OKR_ASSERT(wait_bound_a, 32'(wait_q[q]) < WaitBound)
  end
`endif

endmodule
