// Assertion macros shared by every module.
`ifndef CHR_ASSERT_SVH
`define CHR_ASSERT_SVH

`ifndef SYNTHESIS
`define CHR_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

`define CHR_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`define CHR_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define CHR_ASSERT(name, prop)
`define CHR_ASSERT_KNOWN(name, sig)
`define CHR_COVER(name, prop)
`endif

`endif
