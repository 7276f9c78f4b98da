// Assertion macros shared by every module.
`ifndef OKR_ASSERT_SVH
`define OKR_ASSERT_SVH

`ifdef SYNTHESIS
`define OKR_NO_ASSERT
`endif

`ifndef OKR_NO_ASSERT

`define OKR_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define OKR_ASSUME(name, prop) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define OKR_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define OKR_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: %s is unknown", `"sig`");

`else

`define OKR_ASSERT(name, prop)
`define OKR_ASSUME(name, prop)
`define OKR_COVER(name, prop)
`define OKR_ASSERT_KNOWN(name, sig)

`endif

`endif
