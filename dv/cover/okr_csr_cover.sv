// Cover points of the APB register block, bound into okr_csr.
module okr_csr_cover
  import okr_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 start,
    input logic                 pwrite_i,
    input logic [         31:0] paddr_i,
    input logic [         31:0] pwdata_i,
    input logic [          2:0] pprot_i,
    input logic [          3:0] pstrb_i,
    input logic                 aligned,
    input logic                 in_global,
    input logic                 glob_mapped,
    input logic                 in_port,
    input logic                 in_table,
    input logic                 glob_read_only,
    input logic                 held,
    input logic                 pready_o,
    input logic                 pslverr_o,
    input logic [NumCauses-1:0] cause_seen_i
);

  `include "okr_assert.svh"

  // ERROR RESPONSES DECIDED AT THE ROOT
  `OKR_COVER(err_unprivileged_c, start && pwrite_i && !pprot_i[0])
  `OKR_COVER(err_read_strobe_c, start && !pwrite_i && pstrb_i != '0)
  `OKR_COVER(err_unaligned_c, start && !aligned)
  `OKR_COVER(err_global_unmapped_c, start && in_global && !glob_mapped)
  `OKR_COVER(err_no_region_c, start && !in_global && !in_port && !in_table)
  `OKR_COVER(err_global_read_only_c, start && pwrite_i && in_global && glob_read_only)
  `OKR_COVER(table_access_held_c, start && held)
  `OKR_COVER(error_response_c, pready_o && pslverr_o)

  // IRQ_STATUS W1C AGAINST A SET OF THE SAME BIT
  logic        irq_clear;
  logic [31:0] clear_bits;
  logic [31:0] set_bits;

  assign irq_clear = start && pwrite_i && pprot_i[0] && paddr_i == 32'h40;
  assign clear_bits = irq_clear ? pwdata_i & {{8{pstrb_i[3]}}, {8{pstrb_i[2]}}, {8{pstrb_i[1]}}, {8{pstrb_i[0]}}} : '0;
  assign set_bits = 32'(cause_seen_i) & 32'h001F_FFFE;

  `OKR_COVER(irq_clear_with_set_c, (clear_bits & set_bits) != '0)

  // Cause bits by the stated rule: a set wins over the clear of its cycle.
  always @(posedge clk_i) begin
    if (rst_ni && okr_race_pkg::irq_watch) begin
      if ((clear_bits & set_bits) != '0) okr_race_pkg::irq_races++;
      okr_race_pkg::irq_expect = (okr_race_pkg::irq_expect & ~clear_bits) | set_bits;
    end
  end

endmodule
