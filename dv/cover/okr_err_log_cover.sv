// Cover points of the error log, bound into okr_err_log.
module okr_err_log_cover
  import okr_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                lost_clear_i,
    input logic                lost_event_o,
    input logic [CounterW-1:0] lost_inc_q
);

  `include "okr_assert.svh"

  // LOG_LOST WRITE AGAINST A LOST RECORD
  `OKR_COVER(lost_clear_with_loss_c, lost_clear_i && lost_event_o)

  // The lost count by the stated rule: a record lost in the cycle of the write counts after it.
  always @(posedge clk_i) begin
    if (rst_ni && okr_race_pkg::lost_watch) begin
      okr_race_pkg::lost_records += longint'(lost_inc_q);
      if (lost_clear_i && lost_event_o) okr_race_pkg::lost_races++;
      if (lost_clear_i) okr_race_pkg::lost_expect = longint'(lost_inc_q);
      else okr_race_pkg::lost_expect += longint'(lost_inc_q);
    end
  end

endmodule
