`ifndef PCR_ASSERT_SVH
`define PCR_ASSERT_SVH

// concurrent checks, off in synthesis
`ifndef SYNTHESIS
`define PCR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");
`define PCR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");
`define PCR_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define PCR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define PCR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define PCR_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
