// Cover points of the APB register block, bound into okr_csr.
module okr_csr_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       start,
    input logic       pwrite_i,
    input logic [2:0] pprot_i,
    input logic [3:0] pstrb_i,
    input logic       aligned,
    input logic       in_global,
    input logic       glob_mapped,
    input logic       in_port,
    input logic       in_table,
    input logic       glob_read_only,
    input logic       held,
    input logic       pready_o,
    input logic       pslverr_o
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

endmodule
