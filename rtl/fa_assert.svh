// Assertion macros

`ifndef FA_ASSERT_SVH
`define FA_ASSERT_SVH

`ifndef SYNTHESIS
`define FA_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

`define FA_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %s failed", `"name`");

`define FA_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Combinational units have no clock, so their checks are deferred immediate assertions
`define FA_ASSERT_COMB(name, prop) \
  always_comb begin \
    name: assert final (prop) \
    else $error("assertion %s failed", `"name`"); \
  end
`else
`define FA_ASSERT(name, prop, clk, rst_n)
`define FA_ASSERT_KNOWN(name, sig, clk, rst_n)
`define FA_COVER(name, prop, clk, rst_n)
`define FA_ASSERT_COMB(name, prop)
`endif

`endif
