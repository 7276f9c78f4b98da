// Cover points of the input buffer, bound into every okr_inbuf.
module okr_inbuf_cover
  import okr_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             rel_valid,
    input logic             rel_open_old,
    input logic [TimeW-1:0] rel_age
);

  `include "okr_assert.svh"

  // OLD AT RELEASE
  // The stamp has wrapped past the old range, and only the open-age mark makes it old.
  `OKR_COVER(release_wrapped_c, rel_valid && rel_open_old && !rel_age[TimeW-1])

endmodule
