// Discard walker of the input buffer, one slot back to the free lists per cycle.
module okr_inbuf_walker
  import okr_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    // Discarded chain, one per cycle
    input  logic             append_i,
    input  logic [  VcW-1:0] append_vc_i,
    input  logic [SlotW-1:0] append_head_i,
    input  logic [SlotW-1:0] append_tail_i,
    // Slot freed this cycle
    output logic             walk_valid_o,
    output logic [SlotW-1:0] walk_slot_o,
    output logic [  VcW-1:0] walk_vc_o,
    input  logic [SlotW-1:0] walk_next_i,    // next pointer of walk_slot_o
    // Next-pointer write that joins a chain to a list
    output logic             link_valid_o,
    output logic [SlotW-1:0] link_slot_o,
    output logic [SlotW-1:0] link_next_o,
    output logic             busy_o
);

  `include "okr_assert.svh"

  // GARBAGE LISTS
  // One list per input VC, so every freed slot is reported with its VC.
  logic [NumVcs-1:0] list_valid_q;
  logic [NumVcs-1:0][SlotW-1:0] list_head_q;
  logic [NumVcs-1:0][SlotW-1:0] list_tail_q;

  logic [NumVcs-1:0] grant;
  logic walk_valid;
  logic [VcW-1:0] walk_vc;
  logic walk_at_end;

  okr_rr_arb #(
      .N(NumVcs)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (list_valid_q),
      .advance_i(1'b1),
      .grant_o  (grant),
      .valid_o  (walk_valid)
  );

  always_comb begin
    walk_vc = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (grant[v]) begin
        walk_vc = VcW'(v);
      end
    end
  end

  assign walk_at_end = list_head_q[walk_vc] == list_tail_q[walk_vc];
  assign walk_valid_o = walk_valid;
  assign walk_slot_o = list_head_q[walk_vc];
  assign walk_vc_o = walk_vc;
  assign busy_o = |list_valid_q;

  // APPEND
  // When the last slot of a list is walked in the cycle a chain joins it, the head is
  // loaded from the chain, because the next pointer of the freed slot is not written.
  assign link_valid_o = append_i && list_valid_q[append_vc_i]
      && !(walk_valid && walk_vc == append_vc_i && walk_at_end);
  assign link_slot_o = list_tail_q[append_vc_i];
  assign link_next_o = append_head_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q <= '0;
      list_head_q  <= '0;
      list_tail_q  <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (walk_valid && walk_vc == VcW'(v)) begin
          if (walk_at_end) begin
            list_valid_q[v] <= 1'b0;
          end else begin
            list_head_q[v] <= walk_next_i;
          end
        end
        if (append_i && append_vc_i == VcW'(v)) begin
          list_tail_q[v] <= append_tail_i;
          if (!list_valid_q[v] || (walk_valid && walk_vc == VcW'(v) && walk_at_end)) begin
            list_valid_q[v] <= 1'b1;
            list_head_q[v]  <= append_head_i;
          end
        end
      end
    end
  end

  // ASSERTIONS
  `OKR_ASSERT_KNOWN(walk_valid_known_a, walk_valid_o)
  `OKR_ASSERT(link_not_walked_a, link_valid_o && walk_valid_o |-> link_slot_o != walk_slot_o)

endmodule
