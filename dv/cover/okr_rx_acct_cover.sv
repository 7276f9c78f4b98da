// Cover points of the input buffer slot accounting, bound into every okr_rx_acct.
module okr_rx_acct_cover
  import okr_pkg::*;
#(
    parameter int unsigned UsedW = 8
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         wr_valid_i,
    input logic [   VcW-1:0]            wr_vc_i,
    input logic [NumVcs-1:0]            slot_avail_o,
    input logic [NumVcs-1:0][UsedW-1:0] used_q,
    input logic [ UsedW-1:0]            shared_q
);

  `include "okr_assert.svh"

  localparam logic [UsedW-1:0] Reserve = UsedW'(VcReserve);
  localparam logic [UsedW-1:0] Shared = UsedW'(SharedSlots);

  // SHARED POOL
  `OKR_COVER(write_crosses_reserve_c, wr_valid_i && used_q[wr_vc_i] == Reserve)
  `OKR_COVER(shared_full_c, shared_q == Shared)
  `OKR_COVER(shared_full_reserve_left_c,
             shared_q == Shared && wr_valid_i && used_q[wr_vc_i] < Reserve)
  `OKR_COVER(vc_refused_c, shared_q == Shared && slot_avail_o != '1)

endmodule
