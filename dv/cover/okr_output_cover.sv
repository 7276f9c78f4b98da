// Cover points of the output port, bound into every okr_output.
module okr_output_cover
  import okr_pkg::*;
#(
    parameter int unsigned NumRows = 8
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic [NumRows-1:0][NumVcs-1:0] buf_waiting,
    input logic [NumRows-1:0][NumVcs-1:0] drain_rdy
);

  `include "okr_assert.svh"

  logic [NumRows-1:0] row_waiting;
  logic [NumRows-1:0] row_two_drains;

  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      row_waiting[r]    = |buf_waiting[r];
      row_two_drains[r] = $countones(drain_rdy[r]) > 1;
    end
  end

  // CONVERGENCE
  // Every column buffer of the output holds a waiting packet, so every row converges on it.
  `OKR_COVER(all_rows_converge_c, row_waiting == '1)
  `OKR_COVER(two_vcs_drain_one_buffer_c, row_two_drains != '0)

endmodule
