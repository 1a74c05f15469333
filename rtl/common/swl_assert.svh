// Assertion macros shared by every module
`ifndef SWL_ASSERT_SVH
`define SWL_ASSERT_SVH

`ifndef SYNTHESIS

`define SWL_ASSERT(__name, __prop, __clk = clk_i, __rst_n = rst_ni) \
  __name: assert property (@(posedge __clk) disable iff (!(__rst_n)) (__prop)) \
    else $error("%m: %s", `"__name`");

`define SWL_ASSERT_KNOWN(__name, __sig, __clk = clk_i, __rst_n = rst_ni) \
  `SWL_ASSERT(__name, !$isunknown(__sig), __clk, __rst_n)

// Valid must stay up and its payload steady until ready
`define SWL_ASSERT_HANDSHAKE(__name, __valid, __ready, __data, __clk = clk_i, __rst_n = rst_ni) \
  `SWL_ASSERT(__name, (__valid) && !(__ready) |=> (__valid) && $stable(__data), __clk, __rst_n)

`define SWL_ASSERT_ONEHOT0(__name, __sig, __clk = clk_i, __rst_n = rst_ni) \
  `SWL_ASSERT(__name, $onehot0(__sig), __clk, __rst_n)

`define SWL_COVER(__name, __prop, __clk = clk_i, __rst_n = rst_ni) \
  __name: cover property (@(posedge __clk) disable iff (!(__rst_n)) (__prop));

`else

`define SWL_ASSERT(__name, __prop, __clk = clk_i, __rst_n = rst_ni)
`define SWL_ASSERT_KNOWN(__name, __sig, __clk = clk_i, __rst_n = rst_ni)
`define SWL_ASSERT_HANDSHAKE(__name, __valid, __ready, __data, __clk = clk_i, __rst_n = rst_ni)
`define SWL_ASSERT_ONEHOT0(__name, __sig, __clk = clk_i, __rst_n = rst_ni)
`define SWL_COVER(__name, __prop, __clk = clk_i, __rst_n = rst_ni)

`endif

`endif
