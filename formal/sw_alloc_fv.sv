// Formal harness: column VC locks and the grant bound of the subswitch allocator.
module okr_sw_alloc_fv
  import okr_pkg::*;
#(
    parameter int unsigned NumRows = 2,
    parameter int unsigned NumCols = 2,
    localparam int unsigned KeyW = TimeW - 1
) (
    input logic                                     clk_i,
    input logic       [NumCols-1:0][NumVcs-1:0]           head_valid_i,
    input flit_side_t [NumCols-1:0][NumVcs-1:0]           head_side_i,
    input logic       [NumCols-1:0][NumVcs-1:0][KeyW-1:0] head_key_i,
    input vc_credit_t [NumRows-1:0]                       col_credit_i
);

  localparam int unsigned RowSelW = $clog2(NumRows);
  localparam int unsigned UrgentWait = 16 * NumCols;
  localparam int unsigned UrgentBound = (2 * NumVcs - 1) * NumCols;
  localparam int unsigned GrantBound = UrgentWait + UrgentBound;
  localparam int unsigned WaitW = $clog2(GrantBound + 1);

  // RESET
  // The initial value is formal-only. It holds reset in the first cycle and never again.
  // The unit releases its registers one cycle later through its reset stage, and the
  // models and checks here release with them.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = u_dut.rst_n;

  // DESIGN
  logic [NumCols-1:0]              grant;
  logic [NumCols-1:0][    VcW-1:0] grant_vc;
  logic [NumRows-1:0][NumCols-1:0] col_grant;

  okr_sw_alloc #(
      .NumRows(NumRows),
      .NumCols(NumCols)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (started_q),
      .head_valid_i(head_valid_i),
      .head_side_i (head_side_i),
      .head_key_i  (head_key_i),
      .col_credit_i(col_credit_i),
      .grant_o     (grant),
      .grant_vc_o  (grant_vc),
      .col_grant_o (col_grant)
  );

  // GRANTS BY ROW BUFFER VC AND BY COLUMN VC
  logic [NumCols-1:0][NumVcs-1:0] vc_grant;
  logic [NumRows-1:0][NumVcs-1:0] col_vc_grant;
  logic [NumRows-1:0][NumVcs-1:0][ColW-1:0] col_vc_src;

  always_comb begin
    col_vc_grant = '0;
    col_vc_src   = '0;
    for (int b = 0; b < NumCols; b++) begin
      for (int v = 0; v < NumVcs; v++) begin
        vc_grant[b][v] = grant[b] && grant_vc[b] == VcW'(v);
      end
    end
    for (int r = 0; r < NumRows; r++) begin
      for (int b = 0; b < NumCols; b++) begin
        if (col_grant[r][b]) begin
          col_vc_grant[r][grant_vc[b]] = 1'b1;
          col_vc_src[r][grant_vc[b]]   = ColW'(b);
        end
      end
    end
  end

  // ROW BUFFER MODEL
  // A row buffer VC holds its head until it is granted. After a header its flits are the
  // body of the same packet, for the same output row, up to the tail.
  logic [NumCols-1:0][NumVcs-1:0]              in_packet_q;
  logic [NumCols-1:0][NumVcs-1:0][RowSelW-1:0] packet_row_q;
  logic [NumCols-1:0][NumVcs-1:0]              held_valid_q;
  flit_side_t [NumCols-1:0][NumVcs-1:0]        held_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q  <= '0;
      packet_row_q <= '0;
      held_valid_q <= '0;
      held_side_q  <= '0;
    end else begin
      for (int b = 0; b < NumCols; b++) begin
        for (int v = 0; v < NumVcs; v++) begin
          held_valid_q[b][v] <= head_valid_i[b][v] && !vc_grant[b][v];
          held_side_q[b][v]  <= head_side_i[b][v];
          if (vc_grant[b][v]) begin
            in_packet_q[b][v]  <= !head_side_i[b][v].last;
            packet_row_q[b][v] <= head_side_i[b][v].out_row[RowSelW-1:0];
          end
        end
      end
    end
  end

  logic [NumCols-1:0][NumVcs-1:0] head_legal;

  always_comb begin
    for (int b = 0; b < NumCols; b++) begin
      for (int v = 0; v < NumVcs; v++) begin
        head_legal[b][v] = !head_valid_i[b][v]
            || (head_side_i[b][v].first == !in_packet_q[b][v]
                && 32'(head_side_i[b][v].out_row) < NumRows
                && (head_side_i[b][v].first
                    || head_side_i[b][v].out_row[RowSelW-1:0] == packet_row_q[b][v]));
        if (held_valid_q[b][v]) begin
          head_legal[b][v] &= head_valid_i[b][v] && head_side_i[b][v] == held_side_q[b][v];
        end
      end
    end
  end

  // COLUMN BUFFER MODEL
  // A column buffer VC returns a credit only for a flit it was granted and still holds.
  logic [NumRows-1:0][NumVcs-1:0][VcDepthW:0] col_held_q;
  logic [NumRows-1:0] credit_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_held_q <= '0;
    end else begin
      for (int r = 0; r < NumRows; r++) begin
        for (int v = 0; v < NumVcs; v++) begin
          col_held_q[r][v] <= col_held_q[r][v] + (VcDepthW + 1)'(col_vc_grant[r][v])
              - (VcDepthW + 1)'(col_credit_i[r].valid && col_credit_i[r].vc == VcW'(v));
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      credit_legal[r] = !col_credit_i[r].valid || col_held_q[r][col_credit_i[r].vc] != '0;
    end
  end

  // ASSUMPTIONS
  heads_m: assume property (@(posedge clk_i) !rst_ni || head_legal == '1);
  credits_m: assume property (@(posedge clk_i) !rst_ni || credit_legal == '1);

  // The bound task takes the lock and credit properties as proved by the locks task.
`ifdef FV_BOUND
`define FV_LOCK_CHECK assume
`else
`define FV_LOCK_CHECK assert
`endif

  // COLUMN VC OWNERSHIP
  // Per (output row, VC): a header opens it for its row buffer, and until the tail only
  // that row buffer is granted on it, with body flits only.
  logic [NumRows-1:0][NumVcs-1:0]           open_q;
  logic [NumRows-1:0][NumVcs-1:0][ColW-1:0] owner_q;
  logic [NumRows-1:0][NumVcs-1:0]           no_interleave;
  logic [NumRows-1:0][NumVcs-1:0]           credit_bound;

  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic [ColW-1:0] src;
        src = col_vc_src[r][v];
        no_interleave[r][v] = !col_vc_grant[r][v]
            || (open_q[r][v] ? (src == owner_q[r][v] && !head_side_i[src][v].first)
                             : head_side_i[src][v].first);
        credit_bound[r][v] = col_held_q[r][v] <= (VcDepthW + 1)'(VcDepth);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= '0;
      owner_q <= '0;
    end else begin
      for (int r = 0; r < NumRows; r++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (col_vc_grant[r][v]) begin
            open_q[r][v]  <= !head_side_i[col_vc_src[r][v]][v].last;
            owner_q[r][v] <= col_vc_src[r][v];
          end
        end
      end
    end
  end

  no_interleave_p: `FV_LOCK_CHECK property (@(posedge clk_i) !rst_ni || no_interleave == '1);
  credit_bound_p: `FV_LOCK_CHECK property (@(posedge clk_i) !rst_ni || credit_bound == '1);

  // HELPERS
  // The allocator's credits and locks against the models, which keeps the induction from
  // starting in a state that no run can reach.
  vc_credit_t [NumRows-1:0] credit_q;
  logic [NumRows-1:0][NumVcs-1:0] credit_match;
  logic [NumRows-1:0][NumVcs-1:0] lock_match;
  logic [NumCols-1:0][NumVcs-1:0] packet_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= col_credit_i;
    end
  end

  // A tail can hand the lock to a waiting header, which then holds it before its grant.
  function automatic logic lock_passed_ok(int r, int v);
    logic [ColW-1:0] owner;
    owner = u_dut.lock_owner_q[r][v];
    return 32'(owner) < NumCols && !in_packet_q[owner][v] && held_valid_q[owner][v]
        && held_side_q[owner][v].first
        && held_side_q[owner][v].out_row[RowSelW-1:0] == RowSelW'(r);
  endfunction

  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      for (int v = 0; v < NumVcs; v++) begin
        credit_match[r][v] = (VcDepthW + 1)'(u_dut.credit_count_q[r][v]) + col_held_q[r][v]
            + (VcDepthW + 1)'(credit_q[r].valid && credit_q[r].vc == VcW'(v))
            == (VcDepthW + 1)'(VcDepth);
        lock_match[r][v] = open_q[r][v]
            ? (u_dut.lock_valid_q[r][v] && u_dut.lock_owner_q[r][v] == owner_q[r][v]
               && 32'(owner_q[r][v]) < NumCols
               && in_packet_q[owner_q[r][v]][v]
               && packet_row_q[owner_q[r][v]][v] == RowSelW'(r))
            : (!u_dut.lock_valid_q[r][v] || lock_passed_ok(r, v));
      end
    end
    for (int b = 0; b < NumCols; b++) begin
      for (int v = 0; v < NumVcs; v++) begin
        packet_match[b][v] = !in_packet_q[b][v]
            || (open_q[packet_row_q[b][v]][v] && owner_q[packet_row_q[b][v]][v] == ColW'(b));
      end
    end
  end

  credit_h: `FV_LOCK_CHECK property (@(posedge clk_i) !rst_ni || credit_q == u_dut.col_credit_q);
  credit_count_h: `FV_LOCK_CHECK property (@(posedge clk_i) !rst_ni || credit_match == '1);
  lock_h: `FV_LOCK_CHECK property (@(posedge clk_i) !rst_ni || lock_match == '1);
  packet_h: `FV_LOCK_CHECK property (@(posedge clk_i) !rst_ni || packet_match == '1);

  // GRANT BOUND
  // Cycles that a request has stayed eligible without a grant, in all and while urgent. A
  // request turns urgent after UrgentWait of them, and then waits at most UrgentBound more.
  logic [NumCols-1:0][NumVcs-1:0][WaitW-1:0] waited_q;
  logic [NumCols-1:0][NumVcs-1:0][WaitW-1:0] urgent_waited_q;
  logic [NumCols-1:0][NumVcs-1:0]            in_bound;
  logic [NumCols-1:0][NumVcs-1:0]            urgent_in_bound;
  logic [NumCols-1:0][NumVcs-1:0]            urgency_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q        <= '0;
      urgent_waited_q <= '0;
    end else begin
      for (int b = 0; b < NumCols; b++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (!u_dut.eligible[b][v] || vc_grant[b][v]) begin
            waited_q[b][v]        <= '0;
            urgent_waited_q[b][v] <= '0;
          end else begin
            if (waited_q[b][v] != '1) begin
              waited_q[b][v] <= waited_q[b][v] + 1'b1;
            end
            if (u_dut.urgent[b][v] && urgent_waited_q[b][v] != '1) begin
              urgent_waited_q[b][v] <= urgent_waited_q[b][v] + 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumCols; b++) begin
      for (int v = 0; v < NumVcs; v++) begin
        in_bound[b][v] = 32'(waited_q[b][v]) < GrantBound;
        urgent_in_bound[b][v] = 32'(urgent_waited_q[b][v]) < UrgentBound;
        urgency_match[b][v] = 32'(waited_q[b][v]) < UrgentWait
            ? (32'(u_dut.wait_q[b][v]) == 32'(waited_q[b][v]) && urgent_waited_q[b][v] == '0)
            : (u_dut.urgent[b][v]
               && 32'(urgent_waited_q[b][v]) == 32'(waited_q[b][v]) - UrgentWait);
      end
    end
  end

`ifdef FV_BOUND
  urgency_p: assert property (@(posedge clk_i) !rst_ni || urgency_match == '1);
  urgent_bound_p: assert property (@(posedge clk_i) !rst_ni || urgent_in_bound == '1);
  grant_bound_p: assert property (@(posedge clk_i) !rst_ni || in_bound == '1);

  // URGENT PROGRESS
  // Every cycle an urgent request waits is a pass, in which its row buffer is granted
  // another VC, or a loss, in which it is not granted. Each pass moves the row buffer's
  // round robin closer to the request, so there are at most NumVcs - 1. A loss means the
  // output row's arbiter granted the other row buffer, which leaves its pointer on this
  // one, so a row buffer loses at most once per output row between two of its grants.
  // The last rule holds for two row buffers, the size of this task.
  localparam int unsigned InputPasses = NumVcs - 1;
  localparam int unsigned ColumnLosses = NumRows;

  logic [NumCols-1:0][NumVcs-1:0][WaitW-1:0] passes_q;
  logic [NumCols-1:0][NumVcs-1:0][WaitW-1:0] losses_q;
  logic [NumCols-1:0][NumRows-1:0]           lost_row_q;  // refused since its last grant

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q   <= '0;
      losses_q   <= '0;
      lost_row_q <= '0;
    end else begin
      for (int b = 0; b < NumCols; b++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (u_dut.eligible[b][v] && u_dut.urgent[b][v] && !vc_grant[b][v]) begin
            passes_q[b][v] <= passes_q[b][v] + WaitW'(grant[b]);
            losses_q[b][v] <= losses_q[b][v] + WaitW'(!grant[b]);
          end else begin
            passes_q[b][v] <= '0;
            losses_q[b][v] <= '0;
          end
        end
        if (grant[b]) begin
          lost_row_q[b] <= '0;
        end else if (u_dut.pick_valid[b]) begin
          lost_row_q[b][u_dut.pick_row[b]] <= 1'b1;
        end
      end
    end
  end

  // Round robin distance from a pointer mask to a request: the requests served first.
  function automatic int unsigned rr_distance(logic [NumVcs-1:0] mask, int unsigned index);
    int unsigned distance;
    distance = 0;
    for (int i = 0; i < NumVcs; i++) begin
      if (mask[index] ? (i < index && mask[i]) : (mask[i] || i < index)) begin
        distance++;
      end
    end
    return distance;
  endfunction

  logic [NumCols-1:0][NumVcs-1:0]  input_mask;
  logic [NumRows-1:0][NumCols-1:0] column_mask;

  for (genvar b = 0; b < NumCols; b++) begin : gen_input_mask
    assign input_mask[b] = u_dut.gen_input_stage[b].u_arb.u_rr.mask_q;
  end
  for (genvar r = 0; r < NumRows; r++) begin : gen_column_mask
    assign column_mask[r] = u_dut.gen_output_stage[r].u_arb.u_rr.mask_q;
  end

  logic [NumCols-1:0]              input_mask_ok;
  logic [NumCols-1:0][NumVcs-1:0]  passes_ok;
  logic [NumCols-1:0][NumVcs-1:0]  losses_ok;
  logic [NumCols-1:0][NumVcs-1:0]  split_ok;
  logic [NumCols-1:0][NumRows-1:0] column_ok;

  always_comb begin
    for (int b = 0; b < NumCols; b++) begin
      logic [NumVcs-1:0] mask;
      logic [NumVcs-1:0] below;
      mask = input_mask[b];
      below = ~mask;
      input_mask_ok[b] = (below & (below + 1'b1)) == '0;
      for (int v = 0; v < NumVcs; v++) begin
        split_ok[b][v] = urgent_waited_q[b][v] == passes_q[b][v] + losses_q[b][v];
        passes_ok[b][v] = !u_dut.urgent[b][v]
            || 32'(passes_q[b][v]) + rr_distance(mask, v) <= InputPasses;
        losses_ok[b][v] = !u_dut.urgent[b][v]
            || 32'(losses_q[b][v])
               <= ColumnLosses * 32'(passes_q[b][v]) + 32'($countones(lost_row_q[b]));
      end
      for (int r = 0; r < NumRows; r++) begin
        column_ok[b][r] = !lost_row_q[b][r]
            || column_mask[r] == ~((NumCols'(1) << b) - 1'b1)
            || (b == 0 && column_mask[r] == '0);
      end
    end
  end

  input_mask_h: assert property (@(posedge clk_i) !rst_ni || input_mask_ok == '1);
  split_h: assert property (@(posedge clk_i) !rst_ni || split_ok == '1);
  passes_h: assert property (@(posedge clk_i) !rst_ni || passes_ok == '1);
  losses_h: assert property (@(posedge clk_i) !rst_ni || losses_ok == '1);
  column_h: assert property (@(posedge clk_i) !rst_ni || column_ok == '1);
`endif

endmodule
