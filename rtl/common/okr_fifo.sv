// Flop FIFO with valid/ready on both sides.
module okr_fifo #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned Width  = 8,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [CountW-1:0] count_o
);

  `include "okr_assert.svh"

  logic [Width-1:0] data_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;
  logic [PtrW-1:0] ptr_distance;

  assign in_ready_o = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = data_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign ptr_distance = (wr_ptr_q >= rd_ptr_q) ? wr_ptr_q - rd_ptr_q
                                               : PtrW'(Depth) - rd_ptr_q + wr_ptr_q;

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      data_q[wr_ptr_q] <= in_data_i;
    end
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // ASSERTIONS
  // Callers must never offer a word to a full FIFO or take from an empty one.
  `OKR_ASSERT(no_overflow_a, in_valid_i |-> in_ready_o)
  `OKR_ASSERT(no_underflow_a, out_ready_i |-> out_valid_o)
  `OKR_ASSERT(count_in_range_a, count_q <= CountW'(Depth))
  `OKR_ASSERT(pointers_match_count_a,
              ptr_distance == PtrW'((count_q == CountW'(Depth)) ? 0 : count_q))
  `OKR_ASSERT_KNOWN(out_valid_known_a, out_valid_o)

endmodule
