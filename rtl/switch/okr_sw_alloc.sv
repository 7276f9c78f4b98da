// Separable input-first allocator of the subswitch with column credits and column VC locks.
module okr_sw_alloc
  import okr_pkg::*;
#(
    parameter int unsigned NumRows = 8,
    parameter int unsigned NumCols = 8,
    localparam int unsigned KeyW = TimeW - 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumCols-1:0][NumVcs-1:0] head_valid_i,
    input flit_side_t [NumCols-1:0][NumVcs-1:0] head_side_i,
    input logic [NumCols-1:0][NumVcs-1:0][KeyW-1:0] head_key_i,  // saturated age
    input vc_credit_t [NumRows-1:0] col_credit_i,  // raw
    output logic [NumCols-1:0] grant_o,  // by row buffer
    output logic [NumCols-1:0][VcW-1:0] grant_vc_o,
    output logic [NumRows-1:0][NumCols-1:0] col_grant_o  // by column channel, one-hot
);

  `include "okr_assert.svh"

  // RESET STAGE
  // The release passes one flop here, so the reset tree of the unit starts and ends inside it.
  logic rst_n;

  okr_reset_sync #(
      .Stages(1)
  ) u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned RowSelW = $clog2(NumRows);

  // A request that has lost UrgentWait cycles in a row beats every request that has not.
  // Once urgent, it waits for at most 2 * NumVcs - 1 urgent picks of its row buffer, and
  // the column's round robin grants each pick within NumCols cycles. UrgentWait is longer
  // than that, so no request turns urgent twice meanwhile, which gives GrantBound.
  localparam int unsigned UrgentWait = 16 * NumCols;
  localparam int unsigned WaitW = $clog2(UrgentWait + 1);

  // COLUMN CREDIT INPUT REGISTER
  vc_credit_t [NumRows-1:0] col_credit_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      col_credit_q <= '0;
    end else begin
      col_credit_q <= col_credit_i;
    end
  end

  // STATE
  logic [NumRows-1:0][NumVcs-1:0][VcDepthW-1:0] credit_count_q;
  logic [NumRows-1:0][NumVcs-1:0]               credit_return;
  logic [NumRows-1:0][NumVcs-1:0]               lock_valid_q;
  logic [NumRows-1:0][NumVcs-1:0][    ColW-1:0] lock_owner_q;
  logic [NumCols-1:0][NumVcs-1:0][   WaitW-1:0] wait_q;

  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      for (int v = 0; v < NumVcs; v++) begin
        credit_return[r][v] = col_credit_q[r].valid && (col_credit_q[r].vc == VcW'(v));
      end
    end
  end

  // ELIGIBILITY AND PRIORITY
  logic [NumCols-1:0][NumVcs-1:0] eligible;
  logic [NumCols-1:0][NumVcs-1:0] urgent;
  logic [NumCols-1:0][NumVcs-1:0] holds_lock;
  logic [NumCols-1:0][NumVcs-1:0] lock_mine;
  logic [NumCols-1:0][NumVcs-1:0] saturated;
  logic [NumCols-1:0][NumVcs-1:0] lock_wait;  // saturated header behind another buffer's lock

  always_comb begin
    for (int b = 0; b < NumCols; b++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic [RowSelW-1:0] row;
        logic               credit_ok;
        logic               lock_ok;
        row = head_side_i[b][v].out_row[RowSelW-1:0];
        credit_ok = (credit_count_q[row][v] != '0) || credit_return[row][v];
        lock_mine[b][v] = lock_valid_q[row][v] && (lock_owner_q[row][v] == ColW'(b));
        if (head_side_i[b][v].first) begin
          lock_ok = !lock_valid_q[row][v] || lock_mine[b][v];
        end else begin
          lock_ok = lock_mine[b][v];
        end
        eligible[b][v] = head_valid_i[b][v] && credit_ok && lock_ok;

        saturated[b][v] = head_key_i[b][v] == '1;
        lock_wait[b][v] = head_valid_i[b][v] && head_side_i[b][v].first && saturated[b][v]
            && lock_valid_q[row][v] && !lock_mine[b][v];

        urgent[b][v] = (wait_q[b][v] == WaitW'(UrgentWait));
        holds_lock[b][v] = lock_mine[b][v];
      end
    end
  end

  // INPUT STAGE
  logic [NumCols-1:0][ NumVcs-1:0] pick;
  logic [NumCols-1:0]              pick_valid;
  logic [NumCols-1:0][RowSelW-1:0] pick_row;
  logic [NumCols-1:0][   KeyW-1:0] pick_key;
  logic [NumCols-1:0]              pick_urgent;
  logic [NumCols-1:0]              pick_first;
  logic [NumCols-1:0]              pick_last;

  for (genvar b = 0; b < NumCols; b++) begin : gen_input_stage
    okr_sw_arb #(
        .N   (NumVcs),
        .KeyW(KeyW)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .req_i    (eligible[b]),
        .urgent_i (urgent[b]),
        .key_i    (head_key_i[b]),
        .hold_i   (holds_lock[b]),
        .advance_i(grant_o[b]),
        .grant_o  (pick[b]),
        .valid_o  (pick_valid[b])
    );
  end

  always_comb begin
    for (int b = 0; b < NumCols; b++) begin
      pick_row[b]    = '0;
      pick_key[b]    = '0;
      pick_urgent[b] = 1'b0;
      pick_first[b]  = 1'b0;
      pick_last[b]   = 1'b0;
      grant_vc_o[b]  = '0;
      for (int v = 0; v < NumVcs; v++) begin
        if (pick[b][v]) begin
          pick_row[b] |= head_side_i[b][v].out_row[RowSelW-1:0];
          pick_key[b] |= head_key_i[b][v];
          pick_urgent[b] |= urgent[b][v];
          pick_first[b] |= head_side_i[b][v].first;
          pick_last[b] |= head_side_i[b][v].last;
          grant_vc_o[b] |= VcW'(v);
        end
      end
    end
  end

  // OUTPUT STAGE
  logic [NumRows-1:0][NumCols-1:0] col_req;
  logic [NumRows-1:0]              col_valid;

  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      for (int b = 0; b < NumCols; b++) begin
        col_req[r][b] = pick_valid[b] && (pick_row[b] == RowSelW'(r));
      end
    end
  end

  for (genvar r = 0; r < NumRows; r++) begin : gen_output_stage
    okr_sw_arb #(
        .N   (NumCols),
        .KeyW(KeyW)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .req_i    (col_req[r]),
        .urgent_i (pick_urgent),
        .key_i    (pick_key),
        .hold_i   ('0),
        .advance_i(1'b1),
        .grant_o  (col_grant_o[r]),
        .valid_o  (col_valid[r])
    );
  end

  always_comb begin
    grant_o = '0;
    for (int r = 0; r < NumRows; r++) begin
      grant_o |= col_grant_o[r];
    end
  end

  // GRANTS BY COLUMN AND VC
  logic [NumRows-1:0][NumVcs-1:0] col_vc_grant;
  logic [NumRows-1:0]             col_grant_first;
  logic [NumRows-1:0]             col_grant_last;
  logic [NumRows-1:0][  ColW-1:0] col_grant_src;
  logic [NumCols-1:0][NumVcs-1:0] vc_granted;

  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      col_vc_grant[r]    = '0;
      col_grant_first[r] = 1'b0;
      col_grant_last[r]  = 1'b0;
      col_grant_src[r]   = '0;
      for (int b = 0; b < NumCols; b++) begin
        if (col_grant_o[r][b]) begin
          col_vc_grant[r] |= pick[b];
          col_grant_first[r] |= pick_first[b];
          col_grant_last[r] |= pick_last[b];
          col_grant_src[r] |= ColW'(b);
        end
      end
    end
    for (int b = 0; b < NumCols; b++) begin
      vc_granted[b] = grant_o[b] ? pick[b] : '0;
    end
  end

  // COLUMN CREDITS
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NumRows; r++) begin
        for (int v = 0; v < NumVcs; v++) begin
          credit_count_q[r][v] <= VcDepthW'(VcDepth);
        end
      end
    end else begin
      for (int r = 0; r < NumRows; r++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (credit_return[r][v] && !col_vc_grant[r][v]) begin
            credit_count_q[r][v] <= credit_count_q[r][v] + 1'b1;
          end else if (col_vc_grant[r][v] && !credit_return[r][v]) begin
            credit_count_q[r][v] <= credit_count_q[r][v] - 1'b1;
          end
        end
      end
    end
  end

  // LOCK WAITERS
  // A header whose age has saturated no longer wins a free lock by age, and it can miss
  // every free cycle while its row buffer serves other VCs. So the tail hands the lock to
  // the first waiting row buffer after the owner, which bounds the wait to one packet of
  // each other row buffer. The pick uses registered lock state and the heads only, so it
  // stays off the grant path.
  logic [NumRows-1:0][NumVcs-1:0][NumCols-1:0] waiter;
  logic [NumRows-1:0][NumVcs-1:0]              waiter_valid;
  logic [NumRows-1:0][NumVcs-1:0][   ColW-1:0] next_owner;

  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic [NumCols-1:0] after_owner;
        logic [NumCols-1:0] waiter_after;
        for (int b = 0; b < NumCols; b++) begin
          waiter[r][v][b] = lock_wait[b][v]
              && head_side_i[b][v].out_row[RowSelW-1:0] == RowSelW'(r);
          after_owner[b] = ColW'(b) > lock_owner_q[r][v];
        end
        waiter_after = waiter[r][v] & after_owner;
        waiter_valid[r][v] = |waiter[r][v];
        next_owner[r][v] = '0;
        for (int b = NumCols - 1; b >= 0; b--) begin
          if (waiter_after != '0 ? waiter_after[b] : waiter[r][v][b]) begin
            next_owner[r][v] = ColW'(b);
          end
        end
      end
    end
  end

  // COLUMN VC LOCKS
  // With no waiter the tail's grant clears the lock, so any header, including the next one
  // of the same row buffer, can take it in the following cycle.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid_q <= '0;
      lock_owner_q <= '0;
    end else begin
      for (int r = 0; r < NumRows; r++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (col_vc_grant[r][v]) begin
            if (col_grant_last[r]) begin
              lock_valid_q[r][v] <= waiter_valid[r][v];
              lock_owner_q[r][v] <= next_owner[r][v];
            end else if (col_grant_first[r]) begin
              lock_valid_q[r][v] <= 1'b1;
              lock_owner_q[r][v] <= col_grant_src[r];
            end
          end
        end
      end
    end
  end

  // WAIT COUNTERS
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int b = 0; b < NumCols; b++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (!eligible[b][v] || vc_granted[b][v]) begin
            wait_q[b][v] <= '0;
          end else if (!urgent[b][v]) begin
            wait_q[b][v] <= wait_q[b][v] + 1'b1;
          end
        end
      end
    end
  end

  // UNUSED FIELDS
  logic unused_side;
  always_comb begin
    unused_side = ^col_valid;
    for (int b = 0; b < NumCols; b++) begin
      for (int v = 0; v < NumVcs; v++) begin
        unused_side ^= ^{head_side_i[b][v].out_col, head_side_i[b][v].out_vc,
                         head_side_i[b][v].len, head_side_i[b][v].out_row,
                         head_side_i[b][v].arrival};
      end
    end
  end

  // ASSERTIONS
  for (genvar r = 0; r < NumRows; r++) begin : gen_col_checks
    `OKR_ASSERT(col_grant_onehot_a, $onehot0(col_grant_o[r]))
    for (genvar v = 0; v < NumVcs; v++) begin : gen_vc
      `OKR_ASSERT(credit_range_a, credit_count_q[r][v] <= VcDepthW'(VcDepth))
      `OKR_ASSERT(
          credit_no_excess_a,
          credit_return[r][v] && !col_vc_grant[r][v] |-> credit_count_q[r][v] < VcDepthW'(VcDepth))
      `OKR_ASSERT(credit_no_overdraw_a,
                  col_vc_grant[r][v] && !credit_return[r][v] |-> credit_count_q[r][v] != '0)
      `OKR_ASSERT(
          lock_owner_grants_a,
          col_vc_grant[r][v] && lock_valid_q[r][v] |-> lock_owner_q[r][v] == col_grant_src[r])
      `OKR_ASSERT(lock_free_body_a,
                  col_vc_grant[r][v] && !lock_valid_q[r][v] |-> col_grant_first[r])
    end
  end

`ifndef OKR_NO_ASSERT
  for (genvar b = 0; b < NumCols; b++) begin : gen_buf_checks
    logic [NumRows-1:0] granted_by;
    for (genvar r = 0; r < NumRows; r++) begin : gen_by
      assign granted_by[r] = col_grant_o[r][b];
    end
    `OKR_ASSERT(one_grant_per_buffer_a, $onehot0(granted_by))
    `OKR_ASSERT(grant_is_eligible_a, grant_o[b] |-> (pick[b] & eligible[b]) != '0)
    for (genvar v = 0; v < NumVcs; v++) begin : gen_vc
      `OKR_ASSERT(body_owns_lock_a,
                  head_valid_i[b][v] && !head_side_i[b][v].first |-> lock_mine[b][v])
      if (NumRows < MaxRows) begin : gen_row_range
        `OKR_ASSERT(row_in_range_a,
                    head_valid_i[b][v] |-> head_side_i[b][v].out_row < RowW'(NumRows))
      end
    end
  end

  // GRANT BOUND
  // Counts the cycles a request has stayed eligible without a grant.
  localparam int unsigned GrantBound = UrgentWait + (2 * NumVcs - 1) * NumCols;
  localparam int unsigned BoundW = $clog2(GrantBound + 2);
  logic [NumCols-1:0][NumVcs-1:0][BoundW-1:0] lost_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else begin
      for (int b = 0; b < NumCols; b++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (!eligible[b][v] || vc_granted[b][v]) begin
            lost_q[b][v] <= '0;
          end else if (lost_q[b][v] <= BoundW'(GrantBound)) begin
            lost_q[b][v] <= lost_q[b][v] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < NumCols; b++) begin : gen_bound_checks
    for (genvar v = 0; v < NumVcs; v++) begin : gen_vc
      `OKR_ASSERT(grant_bound_a, lost_q[b][v] < BoundW'(GrantBound))
    end
  end

  // LOCK WAIT BOUND
  // Counts the tails of other row buffers on the column VC while a header waits on its lock.
  // The last counted tail hands the lock to the header.
  localparam int unsigned PassW = $clog2(NumCols + 1);
  logic [NumCols-1:0][NumVcs-1:0][PassW-1:0] lock_passed_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lock_passed_q <= '0;
    end else begin
      for (int b = 0; b < NumCols; b++) begin
        for (int v = 0; v < NumVcs; v++) begin
          logic [RowSelW-1:0] row;
          row = head_side_i[b][v].out_row[RowSelW-1:0];
          if (!lock_wait[b][v]) begin
            lock_passed_q[b][v] <= '0;
          end else if (col_vc_grant[row][v] && col_grant_last[row]
                       && 32'(lock_passed_q[b][v]) < NumCols) begin
            lock_passed_q[b][v] <= lock_passed_q[b][v] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < NumCols; b++) begin : gen_lock_wait_checks
    for (genvar v = 0; v < NumVcs; v++) begin : gen_vc
      `OKR_ASSERT(lock_wait_bound_a, 32'(lock_passed_q[b][v]) < NumCols)
    end
  end

  // HANDED LOCKS
  // A handed lock has no flit on the column VC yet, so its owner's header must stay at the
  // head until granted. A head that left without a grant would hang the column VC.
  logic [NumRows-1:0][NumVcs-1:0] handed_q;
  logic [NumRows-1:0][NumVcs-1:0] handed_head_ok;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      handed_q <= '0;
    end else begin
      for (int r = 0; r < NumRows; r++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (col_vc_grant[r][v]) begin
            handed_q[r][v] <= col_grant_last[r] && waiter_valid[r][v];
          end
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic [ColW-1:0] owner;
        owner = lock_owner_q[r][v];
        handed_head_ok[r][v] = 32'(owner) < NumCols && head_valid_i[owner][v]
            && head_side_i[owner][v].first
            && head_side_i[owner][v].out_row[RowSelW-1:0] == RowSelW'(r);
      end
    end
  end

  for (genvar r = 0; r < NumRows; r++) begin : gen_handed_checks
    for (genvar v = 0; v < NumVcs; v++) begin : gen_vc
      `OKR_ASSERT(handed_head_a, handed_q[r][v] |-> lock_valid_q[r][v] && handed_head_ok[r][v])
      `OKR_ASSERT(handed_first_a,
                  col_vc_grant[r][v] && lock_valid_q[r][v] && col_grant_first[r] |-> handed_q[r][v])
    end
  end
`endif

endmodule
