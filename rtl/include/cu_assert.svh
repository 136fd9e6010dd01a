// Assertion macros of the fetch unit
`ifndef CU_ASSERT_SVH
`define CU_ASSERT_SVH

// Synthesis and the Yosys elaboration check define CU_SYNTHESIS, so the
// concurrent properties below exist in simulation and lint only.
`ifndef CU_SYNTHESIS

`define CU_ASSERT(__name, __prop, __clk = clk_i, __rst_n = rst_ni) \
  __name: assert property (@(posedge __clk) disable iff (!(__rst_n)) (__prop)) \
    else $error("[ASSERT FAILED] %m %s", `"__name`");

`define CU_ASSUME(__name, __prop, __clk = clk_i, __rst_n = rst_ni) \
  __name: assume property (@(posedge __clk) disable iff (!(__rst_n)) (__prop)) \
    else $error("[ASSUME FAILED] %m %s", `"__name`");

`define CU_COVER(__name, __prop, __clk = clk_i, __rst_n = rst_ni) \
  __name: cover property (@(posedge __clk) disable iff (!(__rst_n)) (__prop));

`define CU_ASSERT_KNOWN(__name, __sig, __clk = clk_i, __rst_n = rst_ni) \
  `CU_ASSERT(__name, !$isunknown(__sig), __clk, __rst_n)

// a valid that is not taken holds, and its payload with it
`define CU_ASSERT_STABLE_HS(__name, __valid, __ready, __payload, __clk = clk_i, __rst_n = rst_ni) \
  `CU_ASSERT(__name, ((__valid) && !(__ready)) |=> ((__valid) && $stable(__payload)), __clk, __rst_n)

`define CU_ASSERT_ONEHOT0(__name, __sig, __clk = clk_i, __rst_n = rst_ni) \
  `CU_ASSERT(__name, $onehot0(__sig), __clk, __rst_n)

`else

`define CU_ASSERT(__name, __prop, __clk = clk_i, __rst_n = rst_ni)
`define CU_ASSUME(__name, __prop, __clk = clk_i, __rst_n = rst_ni)
`define CU_COVER(__name, __prop, __clk = clk_i, __rst_n = rst_ni)
`define CU_ASSERT_KNOWN(__name, __sig, __clk = clk_i, __rst_n = rst_ni)
`define CU_ASSERT_STABLE_HS(__name, __valid, __ready, __payload, __clk = clk_i, __rst_n = rst_ni)
`define CU_ASSERT_ONEHOT0(__name, __sig, __clk = clk_i, __rst_n = rst_ni)

`endif

`endif
