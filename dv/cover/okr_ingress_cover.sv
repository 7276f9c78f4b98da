// Cover points of the ingress checker, bound into every okr_ingress.
module okr_ingress_cover
  import okr_pkg::*;
#(
    parameter int unsigned UsedW = 8
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               active,
    input logic                               rx_first_q,
    input logic                               rx_last_q,
    input logic       [   VcW-1:0]            rx_vc_q,
    input logic       [NumVcs-1:0][      1:0] state_q,
    input logic       [NumVcs-1:0]            framing_q,
    input cause_e                             header_fault,
    input cause_e                             payload_fault,
    input logic       [NumVcs-1:0]            expire,
    input logic                               session_end,
    input route_rsp_t                         route_rsp_i,
    input logic       [NumVcs-1:0][UsedW-1:0] used_q
);

  `include "okr_assert.svh"

  localparam logic [1:0] Closed = 2'd0;
  localparam logic [1:0] Open = 2'd1;
  localparam logic [1:0] Discard = 2'd2;
  localparam logic [UsedW-1:0] Reserve = UsedW'(VcReserve);

  logic [1:0] state;
  logic       header;
  logic       payload;
  logic [1:0] route_state;
  logic       route_fault;
  logic       any_open;
  logic       any_closed;
  logic       any_discard;

  assign state       = state_q[rx_vc_q];
  assign header      = active && rx_first_q;
  assign payload     = active && !rx_first_q;
  assign route_state = state_q[route_rsp_i.in_vc];
  assign route_fault = route_rsp_i.valid && !route_rsp_i.ok;

  always_comb begin
    any_open = 1'b0;
    any_closed = 1'b0;
    any_discard = 1'b0;
    for (int v = 0; v < NumVcs; v++) begin
      any_open |= (state_q[v] == Open);
      any_closed |= (state_q[v] == Closed);
      any_discard |= (state_q[v] == Discard);
    end
  end

  // HEADER FAULTS BY VC STATE
  `OKR_COVER(poison_closed_c, header && header_fault == CausePoison && state == Closed)
  `OKR_COVER(poison_open_c, header && header_fault == CausePoison && state == Open)
  `OKR_COVER(poison_discard_c, header && header_fault == CausePoison && state == Discard)
  `OKR_COVER(hdr_check_closed_c, header && header_fault == CauseHdrCheck && state == Closed)
  `OKR_COVER(hdr_check_open_c, header && header_fault == CauseHdrCheck && state == Open)
  `OKR_COVER(hdr_check_discard_c, header && header_fault == CauseHdrCheck && state == Discard)
  `OKR_COVER(bad_vc_closed_c, header && header_fault == CauseBadVc && state == Closed)
  `OKR_COVER(bad_vc_open_c, header && header_fault == CauseBadVc && state == Open)
  `OKR_COVER(bad_vc_discard_c, header && header_fault == CauseBadVc && state == Discard)
  `OKR_COVER(dest_range_closed_c, header && header_fault == CauseDestRange && state == Closed)
  `OKR_COVER(dest_range_open_c, header && header_fault == CauseDestRange && state == Open)
  `OKR_COVER(dest_range_discard_c, header && header_fault == CauseDestRange && state == Discard)
  `OKR_COVER(overrun_hdr_closed_c, header && header_fault == CauseOverrun && state == Closed)
  `OKR_COVER(overrun_hdr_open_c, header && header_fault == CauseOverrun && state == Open)
  `OKR_COVER(overrun_hdr_discard_c, header && header_fault == CauseOverrun && state == Discard)

  // PAYLOAD FAULTS
  // A good header on an open VC is the truncation of the open packet.
  `OKR_COVER(truncation_c, header && header_fault == CauseNone && state == Open)
  `OKR_COVER(truncation_timeout_c, |expire)
  `OKR_COVER(overlength_c, payload && state == Open && payload_fault == CauseOverlength)
  `OKR_COVER(poison_payload_c, payload && state == Open && payload_fault == CausePoison)
  `OKR_COVER(overrun_payload_c, payload && state == Open && payload_fault == CauseOverrun)
  `OKR_COVER(framing_c, payload && state == Closed && !framing_q[rx_vc_q])
  `OKR_COVER(discard_tail_c, payload && state == Discard && rx_last_q)

  // ROUTE FAULTS BY VC STATE
  `OKR_COVER(unknown_dest_open_c,
             route_fault && route_rsp_i.cause == CauseUnknownDest && route_state == Open)
  `OKR_COVER(unknown_dest_closed_c,
             route_fault && route_rsp_i.cause == CauseUnknownDest && route_state == Closed)
  `OKR_COVER(table_uncorr_open_c,
             route_fault && route_rsp_i.cause == CauseTableUncorr && route_state == Open)
  `OKR_COVER(table_uncorr_closed_c,
             route_fault && route_rsp_i.cause == CauseTableUncorr && route_state == Closed)

  // LINK-DOWN BY VC STATE
  // Link-down with a VC open is a tail lost just before link-down.
  `OKR_COVER(link_down_open_c, session_end && any_open)
  `OKR_COVER(link_down_closed_c, session_end && any_closed)
  `OKR_COVER(link_down_discard_c, session_end && any_discard)

  // RESERVATION BOUNDARY
  `OKR_COVER(bad_at_reserve_c, header && header_fault != CauseNone && used_q[rx_vc_q] == Reserve)
  `OKR_COVER(good_at_reserve_c, header && header_fault == CauseNone && used_q[rx_vc_q] == Reserve)

endmodule
