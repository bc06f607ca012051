// Assertion macros for every cpt_mcs_ module

`ifndef CPT_MCS_ASSERT_SVH
`define CPT_MCS_ASSERT_SVH

`ifndef SYNTHESIS
`define CPT_MCS_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define CPT_MCS_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define CPT_MCS_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

// Known value once out of reset
`define CPT_MCS_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `CPT_MCS_ASSERT(name, !$isunknown(sig), clk, rst_n)
`else
`define CPT_MCS_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define CPT_MCS_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define CPT_MCS_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define CPT_MCS_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
