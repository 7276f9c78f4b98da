// Free list of the slots of one input-buffer bank.
module okr_free_list #(
    parameter  int unsigned Depth  = 64,
    localparam int unsigned IdxW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        pop_i,
    output logic [  IdxW-1:0]           pop_idx_o,
    input  logic [       1:0]           push_i,
    input  logic [       1:0][IdxW-1:0] push_idx_i,
    output logic [CountW-1:0]           count_o
);

  `include "okr_assert.svh"

  logic [IdxW-1:0] idx_q[Depth];
  logic [IdxW-1:0] rd_ptr_q;
  logic [IdxW-1:0] wr_ptr_q;
  logic [IdxW-1:0] wr_ptr_second;
  logic [CountW-1:0] count_q;
  logic [1:0] push_count;

  assign pop_idx_o = idx_q[rd_ptr_q];
  assign count_o = count_q;
  assign push_count = 2'(push_i[0]) + 2'(push_i[1]);
  assign wr_ptr_second = wr_ptr_q + IdxW'(push_i[0]);

  // STORAGE AND POINTERS
  // The list resets full, holding every index of the bank in order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Depth; i++) begin
        idx_q[i] <= IdxW'(i);
      end
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= CountW'(Depth);
    end else begin
      if (push_i[0]) begin
        idx_q[wr_ptr_q] <= push_idx_i[0];
      end
      if (push_i[1]) begin
        idx_q[wr_ptr_second] <= push_idx_i[1];
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      wr_ptr_q <= wr_ptr_q + IdxW'(push_count);
      count_q  <= count_q + CountW'(push_count) - CountW'(pop_i);
    end
  end

  // ASSERTIONS
  if (Depth != (1 << IdxW)) begin : gen_depth_check
    $error("okr_free_list: Depth must be a power of two");
  end

  `OKR_ASSERT(pop_not_empty_a, pop_i |-> count_q != '0)
  `OKR_ASSERT(push_not_full_a, 32'(count_q) + 32'(push_count) - 32'(pop_i) <= Depth)
  `OKR_ASSERT(push_distinct_a, (push_i == 2'b11) |-> push_idx_i[0] != push_idx_i[1])

endmodule
