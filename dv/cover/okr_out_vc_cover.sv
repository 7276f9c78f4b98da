// Cover points of one output VC, bound into every okr_out_vc_alloc.
module okr_out_vc_cover #(
    parameter int unsigned NumRows = 8
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               head_valid,
    input logic               head_started,
    input logic               head_issued,
    input logic               head_disc,
    input logic               next_valid,
    input logic               link_fall_i,
    input logic               port_reset_i,
    input logic               drain_i,
    input logic [NumRows-1:0] start_vis_i
);

  `include "okr_assert.svh"

  logic idle;
  logic owned;
  logic started;
  logic sending;
  logic discarding;

  assign idle       = !head_valid;
  assign owned      = head_valid && !head_started && !head_disc;
  assign started    = head_valid && head_started && !head_issued && !head_disc;
  assign sending    = head_valid && head_started && head_issued && !head_disc;
  assign discarding = head_valid && head_disc;

  // LINK-DOWN BY VC STATE
  `OKR_COVER(link_down_idle_c, link_fall_i && idle)
  `OKR_COVER(link_down_owned_c, link_fall_i && owned)
  `OKR_COVER(link_down_started_c, link_fall_i && started)
  `OKR_COVER(link_down_sending_c, link_fall_i && sending)
  `OKR_COVER(link_down_discarding_c, link_fall_i && discarding)
  `OKR_COVER(link_down_next_c, link_fall_i && next_valid)

  // PORT RESET BY VC STATE
  `OKR_COVER(port_reset_idle_c, port_reset_i && idle)
  `OKR_COVER(port_reset_owned_c, port_reset_i && owned)
  `OKR_COVER(port_reset_started_c, port_reset_i && started)
  `OKR_COVER(port_reset_sending_c, port_reset_i && sending)
  `OKR_COVER(port_reset_discarding_c, port_reset_i && discarding)

  // DRAIN AND CONTENTION
  `OKR_COVER(drain_owned_c, drain_i && owned)
  `OKR_COVER(drain_sending_c, drain_i && sending)
  `OKR_COVER(rows_contend_c, $countones(start_vis_i) > 1)
  `OKR_COVER(all_rows_contend_c, start_vis_i == '1)

endmodule
