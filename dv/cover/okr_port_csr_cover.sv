// Cover points of the per-port registers, bound into okr_port_csr.
module okr_port_csr_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic port_access,
    input logic write,
    input logic mapped,
    input logic read_only
);

  `include "okr_assert.svh"

  // ERROR RESPONSES DECIDED AT THE TILE
  `OKR_COVER(err_port_unmapped_c, port_access && !mapped)
  `OKR_COVER(err_port_read_only_c, port_access && write && read_only)

endmodule
