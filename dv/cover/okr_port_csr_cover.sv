// Cover points of the per-port registers, bound into okr_port_csr.
module okr_port_csr_cover
  import okr_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic         [PortW-1:0] port_num_i,
    input logic                     port_access,
    input logic                     write,
    input logic         [     12:0] addr,
    input logic                     mapped,
    input logic                     read_only,
    input port_events_t             events_i
);

  `include "okr_assert.svh"

  // ERROR RESPONSES DECIDED AT THE TILE
  `OKR_COVER(err_port_unmapped_c, port_access && !mapped)
  `OKR_COVER(err_port_read_only_c, port_access && write && read_only)

  // COUNTER CLEAR AGAINST AN INCREMENT
  logic [NumCauses-1:0] cause_clear;
  logic [NumCauses-1:0] cause_inc;
  logic [NumCauses-1:0] cause_inc_q;

  always_comb begin
    for (int c = 0; c < NumCauses; c++) begin
      cause_clear[c] = port_access && write && addr == 13'(32'h40 + 4 * c);
      cause_inc[c]   = events_i.cause[c] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cause_inc_q <= '0;
    else cause_inc_q <= cause_inc;
  end

  // Increments in the clear's cycle and the one before, so the clear meets the registered event
  `OKR_COVER(count_clear_with_inc_c, (cause_clear & cause_inc & cause_inc_q) != '0)

  always @(posedge clk_i) begin
    if (rst_ni && okr_race_pkg::counter_port == int'(port_num_i)) begin
      int unsigned cause;
      longint unsigned inc;
      cause = okr_race_pkg::counter_cause;
      inc   = longint'(events_i.cause[cause]);
      okr_race_pkg::counter_events += inc;
      if (cause_clear[cause]) begin
        okr_race_pkg::counter_expect = inc;
        if (cause_inc[cause]) okr_race_pkg::counter_races++;
        if (cause_inc[cause] && cause_inc_q[cause]) okr_race_pkg::counter_window_races++;
      end else begin
        okr_race_pkg::counter_expect = saturate(okr_race_pkg::counter_expect + inc);
      end
    end
  end

  function automatic longint unsigned saturate(longint unsigned value);
    return value > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : value;
  endfunction

endmodule
