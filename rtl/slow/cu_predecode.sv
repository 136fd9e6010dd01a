`include "cu_assert.svh"

// Slow path after the steer stage. S1 (cu_align) issues the cache request in the
// dispatch cycle and aligns the returned half-lines, and the block is predecoded and
// checked against its prediction on its way into S2, for both entry parcels. S2 picks
// the result of its entry parcel, allocates the placeholders and hands the
// instructions to the decoders. We remember whether the last block straddled its end
// and fell through, so the next block knows its entry parcel.
module cu_predecode
  import cu_pkg::*;
#(
    localparam int unsigned ParcelBits = ParcelBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         blk_valid_i,
    input  logic         blk_may_valid_i,
    output logic         blk_ready_o,
    input  fetch_block_t blk_i,

    input logic       final_valid_i,
    input ftq_final_t final_i,

    input squash_t       squash_i,
    input logic          cancel_valid_i,
    input ftq_ptr_t      cancel_ptr_i,
    input offer_cancel_t offer_cancel_i,

    input logic                    [1:0] kill_valid_i,
    input cu_uc_pkg::uc_kill_set_t       kill_set_i,
    input cu_uc_pkg::uc_kill_way_t       kill_way_i,

    output logic     ic_req_valid_o,
    output logic     ic_req_may_valid_o,
    input  logic     ic_req_ready_i,
    output ic_req_t  ic_req_o,
    input  logic     ic_resp_valid_i,
    input  ic_resp_t ic_resp_i,
    output logic     ic_flush_o,

    output logic        alloc_valid_o,
    input  logic        alloc_ready_i,
    output uopq_alloc_t alloc_o,
    input  uopq_ptr_t   alloc_slot_i,
    input  ftq_ptr_t    alloc_next_ptr_i,

    output logic     [MaxBlockInsns-1:0] insn_valid_o,
    output pd_insn_t [MaxBlockInsns-1:0] insn_o,
    input  logic                         insn_ready_i,

    output logic            early_valid_o,
    output early_redirect_t early_o,

    // fill tap of the micro-op cache, one record per allocated block
    output logic     fill_valid_o,
    output pd_fill_t fill_o,

    // end of a block allocated by the fast path, which the next block may straddle into
    input logic                  fast_end_valid_i,
    input logic [VaddrWidth-1:0] fast_end_pc_i,
    input logic                  fast_end_straddle_i
);

  // ---------------------------------------------------------------------------
  // S1
  // ---------------------------------------------------------------------------
  logic                                              s1_valid;
  logic                                              s1_ready;
  fetch_block_t                                      s1_blk;
  logic         [    BlockParcels:0][ParcelBits-1:0] s1_parcels;
  fault_e                                            s1_fault_lo;
  fault_e                                            s1_fault_hi;
  logic         [IcacheWayWidth-1:0]                 s1_way_lo;
  logic         [IcacheWayWidth-1:0]                 s1_way_hi;
  logic                                              s1_hi_used;
  logic                                              s1_killed;
  logic                                              s1_offer_dropped;

  cu_align u_align (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .blk_valid_i       (blk_valid_i),
      .blk_may_valid_i   (blk_may_valid_i),
      .blk_ready_o       (blk_ready_o),
      .blk_i             (blk_i),
      .final_valid_i     (final_valid_i),
      .final_i           (final_i),
      .squash_i          (squash_i),
      .cancel_valid_i    (cancel_valid_i),
      .cancel_ptr_i      (cancel_ptr_i),
      .offer_cancel_i    (offer_cancel_i),
      .offer_dropped_o   (s1_offer_dropped),
      .kill_valid_i      (kill_valid_i),
      .kill_set_i        (kill_set_i),
      .kill_way_i        (kill_way_i),
      .ic_req_valid_o    (ic_req_valid_o),
      .ic_req_may_valid_o(ic_req_may_valid_o),
      .ic_req_ready_i    (ic_req_ready_i),
      .ic_req_o          (ic_req_o),
      .ic_resp_valid_i   (ic_resp_valid_i),
      .ic_resp_i         (ic_resp_i),
      .ic_flush_o        (ic_flush_o),
      .out_valid_o       (s1_valid),
      .out_ready_i       (s1_ready),
      .out_blk_o         (s1_blk),
      .out_parcels_o     (s1_parcels),
      .out_fault_lo_o    (s1_fault_lo),
      .out_fault_hi_o    (s1_fault_hi),
      .out_way_lo_o      (s1_way_lo),
      .out_way_hi_o      (s1_way_hi),
      .out_hi_used_o     (s1_hi_used),
      .out_killed_o      (s1_killed)
  );

  // ---------------------------------------------------------------------------
  // S2 register
  // ---------------------------------------------------------------------------
  logic                                                s2_valid_q;
  fetch_block_t                                        s2_blk_q;
  logic         [      BlockParcels:0][ParcelBits-1:0] s2_parcels_q;
  fault_e                                              s2_fault_lo_q;
  fault_e                                              s2_fault_hi_q;
  logic         [  IcacheWayWidth-1:0]                 s2_way_lo_q;
  logic         [  IcacheWayWidth-1:0]                 s2_way_hi_q;
  logic                                                s2_hi_used_q;
  logic                                                s2_killed_q;
  logic                                                s2_kill_now;
  logic                                                s2_early_done_q;
  logic                                                prev_straddle_q;
  logic         [      VaddrWidth-1:0]                 prev_end_q;

  logic                                                s2_fire;
  logic                                                s2_cancel;
  logic                                                s2_live;
  logic                                                s2_drop;
  logic                                                s2_load;
  logic                                                s2_next;
  logic                                                early_taken;
  logic                                                entry;

  logic         [BlockUopCntWidth-1:0]                 pd_count;
  logic         [      VaddrWidth-1:0]                 pd_first_pc;
  logic         [      VaddrWidth-1:0]                 pd_exit_pc;
  logic                                                pd_fell_through;
  logic         [      VaddrWidth-1:0]                 pd_end_pc;
  logic                                                pd_straddle;
  logic         [   MaxBlockInsns-1:0]                 pd_insn_valid;
  logic                                                pd_early_valid;

  // The micro-op cache decides to keep a provisional block in the cycle after its
  // final record, when our copy may already have moved into S2. The cancel then
  // drops it here before it allocates, and S2 takes the next block at once.
  assign s2_cancel = s2_valid_q && cancel_valid_i && (cancel_ptr_i == s2_blk_q.ptr);
  assign s2_live = s2_valid_q && !s2_cancel;
  assign s2_fire = s2_live && alloc_ready_i && insn_ready_i;
  assign s2_drop = s2_cancel || (squash_i.valid && (squash_i.all || ftq_younger(
      s2_blk_q.ptr, squash_i.keep_ptr
  )));
  assign s1_ready = !s2_valid_q || s2_fire || s2_cancel;
  assign s2_load = s1_valid && s1_ready;

  // Our own early redirect is the only squash that keeps the S2 block, so it is
  // raised once and the block stays cut at that point afterwards.
  assign early_taken = early_valid_o && squash_i.valid && !squash_i.all &&
      (squash_i.keep_ptr == s2_blk_q.ptr);

  // The end of the block before is final only once that block has allocated,
  // which the queue shows by naming ours as the next block. Until then the entry
  // parcel may still change, so nothing that depends on it is taken or raised.
  assign s2_next = s2_blk_q.ptr == alloc_next_ptr_i;
  assign entry = prev_straddle_q && (s2_blk_q.start == prev_end_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q      <= 1'b0;
      s2_early_done_q <= 1'b0;
      prev_straddle_q <= 1'b0;
      prev_end_q      <= '0;
    end else begin
      if (s2_load) begin
        s2_valid_q      <= 1'b1;
        s2_early_done_q <= 1'b0;
      end else begin
        if (s2_fire || s2_drop) begin
          s2_valid_q <= 1'b0;
        end
        if (early_taken) begin
          s2_early_done_q <= 1'b1;
        end
      end

      if (squash_i.valid && squash_i.all) begin
        prev_straddle_q <= 1'b0;
      end else if (s2_fire && !s2_drop) begin
        prev_straddle_q <= pd_straddle;
        prev_end_q      <= pd_end_pc;
      end else if (fast_end_valid_i) begin
        prev_straddle_q <= fast_end_straddle_i;
        prev_end_q      <= fast_end_pc_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_load) begin
      s2_blk_q      <= s1_blk;
      s2_parcels_q  <= s1_parcels;
      s2_fault_lo_q <= s1_fault_lo;
      s2_fault_hi_q <= s1_fault_hi;
      s2_way_lo_q   <= s1_way_lo;
      s2_way_hi_q   <= s1_way_hi;
      s2_hi_used_q  <= s1_hi_used;
    end
  end

  // lines read by the S2 block that were lost since
  assign s2_kill_now = cu_uc_pkg::uc_read_killed(
      s2_blk_q.start[PageOffsetWidth-1:0],
      s2_way_lo_q,
      s2_way_hi_q,
      s2_hi_used_q,
      kill_valid_i,
      kill_set_i,
      kill_way_i
  );

  always_ff @(posedge clk_i) begin
    if (s2_load) begin
      s2_killed_q <= s1_killed;
    end else if (s2_kill_now) begin
      s2_killed_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Predecode and check
  // ---------------------------------------------------------------------------
  // The check runs on the block as it enters S2 and its result is registered
  // beside s2_blk_q, so the outputs below only pick the entry parcel's result.
  cu_pdcheck #(
      .CheckInS1(1'b1)
  ) u_pdcheck (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s1_load_i     (s2_load),
      .s1_blk_i      (s1_blk),
      .s1_parcels_i  (s1_parcels),
      .s1_fault_lo_i (s1_fault_lo),
      .s1_fault_hi_i (s1_fault_hi),
      .valid_i       (s2_valid_q),
      .blk_i         (s2_blk_q),
      .parcels_i     (s2_parcels_q),
      .fault_lo_i    (s2_fault_lo_q),
      .fault_hi_i    (s2_fault_hi_q),
      .entry_i       (entry),
      .alloc_slot_i  (alloc_slot_i),
      .up_inc_i      ('0),
      .count_o       (pd_count),
      .first_pc_o    (pd_first_pc),
      .exit_pc_o     (pd_exit_pc),
      .fell_through_o(pd_fell_through),
      .end_pc_o      (pd_end_pc),
      .straddle_o    (pd_straddle),
      .insn_valid_o  (pd_insn_valid),
      .insn_o        (insn_o),
      .early_valid_o (pd_early_valid),
      .early_o       (early_o)
  );

  // ---------------------------------------------------------------------------
  // Allocation, decoder hand-off and early redirect
  // ---------------------------------------------------------------------------
  assign alloc_valid_o        = s2_live && insn_ready_i;
  assign alloc_o.ptr          = s2_blk_q.ptr;
  assign alloc_o.count        = pd_count;
  assign alloc_o.first_pc     = pd_first_pc;
  assign alloc_o.exit_pc      = pd_exit_pc;
  assign alloc_o.fell_through = pd_fell_through;
  assign alloc_o.from_fast    = 1'b0;

  assign insn_valid_o         = pd_insn_valid & {MaxBlockInsns{s2_live && alloc_ready_i}};

  // ---------------------------------------------------------------------------
  // Fill tap
  // ---------------------------------------------------------------------------
  // A block that reaches past its page, or holds a fault, is never cached, so we
  // do not need to find the instruction that crosses the page.
  logic [  BlockLenWidth:0] exit_parcels;
  logic [PageOffsetWidth:0] exit_reach;

  assign exit_parcels = (BlockLenWidth + 1)'(pd_exit_pc[LineOffsetWidth:1] -
                                             s2_blk_q.start[LineOffsetWidth:1]);
  assign exit_reach = {1'b0, s2_blk_q.start[PageOffsetWidth-1:0]} +
      (PageOffsetWidth + 1)'({exit_parcels, 1'b0});

  assign fill_valid_o = s2_fire && !s2_drop;
  assign fill_o.ptr = s2_blk_q.ptr;
  assign fill_o.start = s2_blk_q.start;
  assign fill_o.paddr = {s2_blk_q.trans.ppn0, s2_blk_q.start[PageOffsetWidth-1:0]};
  assign fill_o.ppn_next = s2_blk_q.trans.ppn1;
  assign fill_o.entry_parcel = entry;
  assign fill_o.exit_parcels = exit_parcels;
  assign fill_o.count = pd_count;
  assign fill_o.way_lo = s2_way_lo_q;
  assign fill_o.way_hi = s2_way_hi_q;
  assign fill_o.hi_used = s2_hi_used_q;
  // The kills of the allocation cycle itself are left to the fill unit, which
  // registers them, so this record does not wait for the cache's fill choice.
  assign fill_o.cacheable = !s2_killed_q && (s2_fault_lo_q == FaultNone) && (s2_fault_hi_q == FaultNone) &&
      (s2_blk_q.trans.fault0 == FaultNone) && (s2_blk_q.trans.fault1 == FaultNone) &&
      !s2_blk_q.trans.pmp_deny0 && !s2_blk_q.trans.pmp_deny1 &&
      (exit_reach <= (PageOffsetWidth + 1)'(1 << PageOffsetWidth));
  // Raised only for the next block, so early redirects also reach recovery in
  // FTQ order.
  assign early_valid_o = pd_early_valid && !s2_early_done_q && !s2_cancel && s2_next;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CU_ASSERT_KNOWN(AllocValidKnown, alloc_valid_o)
  `CU_ASSERT_KNOWN(EarlyValidKnown, early_valid_o)
  `CU_ASSERT_KNOWN(InsnValidKnown, insn_valid_o)
  `CU_ASSERT(AllocCountMax, alloc_valid_o |-> alloc_o.count <= BlockUopCntWidth'(MaxBlockUops))
  `CU_ASSERT(InsnWithAlloc, |insn_valid_o && insn_ready_i |-> alloc_valid_o && alloc_ready_i)
  `CU_ASSERT(EarlyNamesS2, early_valid_o |-> s2_valid_q && early_o.ptr == s2_blk_q.ptr)
  `CU_ASSERT(LoadIntoFree, s2_load |-> !s2_valid_q || s2_fire || s2_cancel)
  `CU_ASSERT(OneBlockEnds, !(s2_fire && fast_end_valid_i))
  `CU_ASSERT(StagesInOrder, s1_valid && s2_valid_q |-> ftq_younger(s1_blk.ptr, s2_blk_q.ptr))
  // a cancelled P2 offer never gets past S1
  `CU_ASSERT(OfferCancelNotS2,
             offer_cancel_i.valid |-> !(s2_valid_q && (s2_blk_q.ptr == offer_cancel_i.ptr)))
  `CU_COVER(OfferCancelS1, s1_offer_dropped && !squash_i.valid)
  `CU_COVER(CancelS2, s2_cancel && !squash_i.valid)
  `CU_COVER(CancelS2Refill, s2_cancel && s2_load)
  `CU_COVER(OfferCancelWithUcCancel,
            offer_cancel_i.valid && cancel_valid_i && (cancel_ptr_i != offer_cancel_i.ptr))
  `CU_COVER(ZeroUopBlock, alloc_valid_o && alloc_ready_i && alloc_o.count == '0)
  `CU_COVER(EntryParcelOne, s2_valid_q && entry)
  `CU_COVER(EarlyWaitsForOlder, s2_live && pd_early_valid && !s2_early_done_q && !s2_next)

endmodule
