`include "cu_assert.svh"

// Early redirects of predecode and of the fast path, registered on their way
// to recovery. Each source has its own register, loaded straight from the port
// when this cycle's squash leaves its block alive, and the older of the two
// registered redirects is passed on in the next cycle.
module cu_early_arb
  import cu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            slow_valid_i,
    input early_redirect_t slow_i,
    input logic            fast_valid_i,
    input early_redirect_t fast_i,

    input squash_t squash_i,

    output logic            early_valid_o,
    output early_redirect_t early_o
);

  // Survivors of this cycle's squash
  logic slow_load;
  logic fast_load;

  // A source keeps raising its redirect until a squash keeps its block, so a
  // raise is dropped when the squash removes the block or keeps exactly that
  // block (our own registered redirect taking effect).
  assign slow_load = slow_valid_i && (!squash_i.valid || (!squash_i.all && ftq_younger(
      squash_i.keep_ptr, slow_i.ptr
  )));
  assign fast_load = fast_valid_i && (!squash_i.valid || (!squash_i.all && ftq_younger(
      squash_i.keep_ptr, fast_i.ptr
  )));

  // Registers
  logic            slow_valid_q;
  logic            fast_valid_q;
  early_redirect_t slow_q;
  early_redirect_t fast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slow_valid_q <= 1'b0;
      fast_valid_q <= 1'b0;
    end else begin
      slow_valid_q <= slow_load;
      fast_valid_q <= fast_load;
    end
  end

  // The data registers load every cycle. A redirect lives in them for one
  // cycle only, so no enable is needed, and the late valids stay off the
  // wide data path.
  always_ff @(posedge clk_i) begin
    slow_q <= slow_i;
    fast_q <= fast_i;
  end

  // Older first
  logic take_fast;

  assign take_fast = fast_valid_q && (!slow_valid_q || ftq_younger(slow_q.ptr, fast_q.ptr));
  assign early_valid_o = slow_valid_q || fast_valid_q;
  assign early_o = take_fast ? fast_q : slow_q;

  `CU_ASSERT(DistinctBlocks, slow_valid_i && fast_valid_i |-> slow_i.ptr != fast_i.ptr)
  `CU_ASSERT_KNOWN(EarlyValidKnown, early_valid_o)
  `CU_ASSERT_KNOWN(SquashValidKnown, squash_i.valid)
  `CU_ASSERT_KNOWN(EarlyKnown, early_valid_o ? early_o : '0)
  // Both paths raise only for the next block to allocate, so while a registered
  // redirect is passed on every raise names its block or a younger one, which
  // the squash of that cycle keeps or drops. Each redirect is registered once.
  `CU_ASSERT(RegisteredOnce, early_valid_o |-> !(slow_load || fast_load))
  `CU_ASSERT(PassedSquashes, early_valid_o |-> squash_i.valid)
  `CU_COVER(CoverBoth, slow_valid_q && fast_valid_q)
  `CU_COVER(CoverFastOlder, slow_valid_q && fast_valid_q && take_fast)
  `CU_COVER(CoverDropped, (slow_valid_i || fast_valid_i) && !(slow_load || fast_load))

endmodule
