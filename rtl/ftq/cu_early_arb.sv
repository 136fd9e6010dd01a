`include "cu_assert.svh"

// Early redirects of predecode and of the fast path; the older block goes first
module cu_early_arb
  import cu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            slow_valid_i,
    input early_redirect_t slow_i,
    input logic            fast_valid_i,
    input early_redirect_t fast_i,

    output logic            early_valid_o,
    output early_redirect_t early_o
);

  logic take_fast;

  assign take_fast = fast_valid_i && (!slow_valid_i || ftq_younger(slow_i.ptr, fast_i.ptr));
  assign early_valid_o = slow_valid_i || fast_valid_i;
  assign early_o = take_fast ? fast_i : slow_i;

  `CU_ASSERT(DistinctBlocks, slow_valid_i && fast_valid_i |-> slow_i.ptr != fast_i.ptr)
  `CU_ASSERT_KNOWN(EarlyValidKnown, early_valid_o)
  `CU_COVER(CoverBoth, slow_valid_i && fast_valid_i)
  `CU_COVER(CoverFastOlder, slow_valid_i && fast_valid_i && take_fast)

endmodule
