// Formal harness: slot ownership through one free list of the input buffer.
module okr_free_list_fv #(
    parameter int unsigned Depth = 8,
    localparam int unsigned IdxW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic                      clk_i,
    input logic                      pop_i,
    input logic [1:0]                push_i,
    input logic [1:0][IdxW-1:0]      push_idx_i
);

  // RESET
  // The initial value is formal-only. It holds reset in the first cycle and never again.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // DESIGN
  logic [  IdxW-1:0] pop_idx;
  logic [CountW-1:0] count;

  okr_free_list #(
      .Depth(Depth)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .pop_i     (pop_i),
      .pop_idx_o (pop_idx),
      .push_i    (push_i),
      .push_idx_i(push_idx_i),
      .count_o   (count)
  );

  // OWNER MODEL
  // The slots handed out and not yet returned, as the input buffer sees them.
  logic [Depth-1:0] owned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (push_i[k]) begin
          owned_q[push_idx_i[k]] <= 1'b0;
        end
      end
      if (pop_i) begin
        owned_q[pop_idx] <= 1'b1;
      end
    end
  end

  // ASSUMPTIONS
  // The input buffer allocates only from a bank with a free slot, and it frees only
  // owned slots, two distinct ones at most (its double-free check drops the rest).
  pop_has_slot_m: assume property (@(posedge clk_i) !rst_ni || !pop_i || count != '0);
  push_owned_0_m: assume property (@(posedge clk_i) !rst_ni || !push_i[0] || owned_q[push_idx_i[0]]);
  push_owned_1_m: assume property (@(posedge clk_i) !rst_ni || !push_i[1] || owned_q[push_idx_i[1]]);
  push_distinct_m:
  assume property (@(posedge clk_i) !rst_ni || push_i != 2'b11 || push_idx_i[0] != push_idx_i[1]);

  // PROPERTIES
  // The live part of the list holds distinct slots that nobody owns, so with the count sum
  // it holds exactly the free slots. The first two make the proof inductive.
  logic [Depth-1:0] live;
  logic             live_unowned;
  logic             live_distinct;

  always_comb begin
    live_unowned  = 1'b1;
    live_distinct = 1'b1;
    for (int p = 0; p < Depth; p++) begin
      live[p] = 32'(IdxW'(IdxW'(p) - u_dut.rd_ptr_q)) < 32'(u_dut.count_q);
    end
    for (int p = 0; p < Depth; p++) begin
      if (live[p] && owned_q[u_dut.idx_q[p]]) begin
        live_unowned = 1'b0;
      end
      for (int q = p + 1; q < Depth; q++) begin
        if (live[p] && live[q] && u_dut.idx_q[p] == u_dut.idx_q[q]) begin
          live_distinct = 1'b0;
        end
      end
    end
  end

  live_unowned_p: assert property (@(posedge clk_i) !rst_ni || live_unowned);
  live_distinct_p: assert property (@(posedge clk_i) !rst_ni || live_distinct);
  pointers_p:
  assert property (@(posedge clk_i) !rst_ni
                   || u_dut.wr_ptr_q == IdxW'(u_dut.rd_ptr_q + IdxW'(u_dut.count_q)));
  alloc_unowned_p: assert property (@(posedge clk_i) !rst_ni || !pop_i || !owned_q[pop_idx]);
  count_sum_p:
  assert property (@(posedge clk_i) !rst_ni || 32'(count) + $countones(owned_q) == Depth);

endmodule
