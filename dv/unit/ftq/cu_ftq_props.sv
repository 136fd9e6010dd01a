// Pointer, squash and hand-off properties of the fetch target queue

// We count the four pointers from the handshakes we see, remember a tag of every
// enqueued block's start and its length, and check the pointers, the steered
// blocks, the final records passed to the paths, the micro-op cache's copy of the
// head and the training walk against them. A squash rewinds the tail and the
// steer pointer as the queue specification says, so an entry that outlives a squash
// or is steered twice shows up as a wrong pointer or tag. The SymbiYosys harness
// runs the same properties as immediate assertions under FORMAL.
module cu_ftq_props
  import cu_pkg::*;
#(
    // low start bits compared as the tag of a block
    parameter int unsigned TagWidth = VaddrWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       p2_offer_valid_i,
    input logic       enq_valid_i,
    input ftq_enq_t   enq_i,
    input logic       enq_ready_o,
    input ftq_ptr_t   enq_ptr_o,
    input logic       final_valid_i,
    input ftq_final_t final_i,

    input logic          sp_valid_o,
    input logic          sp_may_valid_o,
    input logic          sp_ready_i,
    input fetch_block_t  sp_block_o,
    input logic          fast_valid_o,
    input logic          fast_ready_i,
    input logic          uc_enable_i,
    input offer_cancel_t offer_cancel_o,

    input logic       path_final_valid_o,
    input ftq_final_t path_final_o,
    input logic       steer_load_o,
    input steer_cmp_t steer_next_o,

    input logic                            p1_valid_i,
    input logic           [VaddrWidth-1:0] p1_start_i,
    input logic                            uc_lookup_valid_o,
    input logic           [VaddrWidth-1:0] uc_lookup_start_o,
    input logic                            uc_tags_ready_i,
    input logic                            uc_hit_first_i,
    input logic                            uc_hit_full_i,
    input logic                            cont_valid_i,
    input cont_redirect_t                  cont_i,
    input ftq_ptr_t                        steer_ptr_o,

    input logic [  FtqIdxWidth-1:0] pf_idx_i,
    input logic [BlockLenWidth-1:0] pf_len_o,
    input logic                     pf_final_seen_o,

    input squash_t squash_i,

    input logic    commit_valid_i,
    input commit_t commit_i,
    input logic    train_valid_o,
    input train_t  train_o,
    input logic    train_ready_i,

    // model pointers for the proof's interface rules
    output ftq_ptr_t train_ptr_o,
    output ftq_ptr_t commit_ptr_o,
    output ftq_ptr_t steer_ptr_model_o,
    output ftq_ptr_t tail_ptr_o
);

  typedef logic [TagWidth-1:0] tag_t;

  // tag bits that the page offset of the micro-op cache's copy holds
  localparam int unsigned OffsetTagWidth = (TagWidth < PageOffsetWidth) ? TagWidth : PageOffsetWidth;

  // steps from b forward to a
  function automatic int unsigned ftq_dist(ftq_ptr_t a, ftq_ptr_t b);
    int d;
    d = int'(a.idx) - int'(b.idx) + ((a.wrap != b.wrap) ? FtqDepth : 0);
    if (d < 0) d = d + 2 * FtqDepth;
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  ftq_ptr_t                                           train_q;
  ftq_ptr_t                                           commit_q;
  ftq_ptr_t                                           steer_q;
  ftq_ptr_t                                           tail_q;
  tag_t        [     FtqDepth-1:0]                    tag_q;
  logic        [     FtqDepth-1:0]                    final_seen_q;
  logic        [     FtqDepth-1:0][BlockLenWidth-1:0] len_q;
  logic                                               forced_valid_q;
  ftq_ptr_t                                           forced_ptr_q;
  // last cycle's block, and whether it waited on the slow path alone or at all
  ftq_ptr_t                                           offered_ptr_q;
  tag_t                                               offered_tag_q;
  logic                                               held_valid_q;
  logic                                               waited_valid_q;
  logic                                               waited_provisional_q;
  logic        [BlockLenWidth-1:0]                    waited_len_q;
  // block offered to the slow path alone and not taken, which stays slow
  logic                                               stick_q;
  // last cycle's block, if it waited because its tag read was lost
  logic                                               lost_valid_q;
  ftq_ptr_t                                           lost_ptr_q;
  tag_t                                               lost_tag_q;
  logic                                               lost_provisional_q;
  logic        [BlockLenWidth-1:0]                    lost_len_q;
  // final record of a head taken in the cycle it arrived, due on the paths next
  logic                                               late_due_q;
  ftq_ptr_t                                           late_ptr_q;
  logic        [BlockLenWidth-1:0]                    late_len_q;
  // the micro-op cache's copy of the offered block
  steer_cmp_t                                         copy_q;
  // P2 offer of last cycle that was not enqueued
  logic                                               cancel_due_q;
  ftq_ptr_t                                           cancel_ptr_q;

  // ages from the oldest live entry
  int unsigned                                        commit_age;
  int unsigned                                        steer_age;
  int unsigned                                        tail_age;
  assign commit_age = ftq_dist(commit_q, train_q);
  assign steer_age  = ftq_dist(steer_q, train_q);
  assign tail_age   = ftq_dist(tail_q, train_q);

  logic     full;
  logic     enq_fire;
  logic     sp_fire;
  logic     fast_fire;
  logic     steer_any;
  logic     steer_move;
  logic     bypass;
  logic     train_fire;
  ftq_ptr_t keep_next;

  assign full       = tail_age >= FtqDepth;
  assign enq_fire   = enq_valid_i && enq_ready_o;
  assign sp_fire    = sp_valid_o && sp_ready_i;
  assign fast_fire  = fast_valid_o && fast_ready_i;
  assign steer_any  = sp_fire || fast_fire;
  assign bypass     = steer_q == tail_q;
  assign train_fire = train_valid_o && train_ready_i;
  assign keep_next  = ftq_inc(squash_i.keep_ptr);

  // a final record for an entry that is no longer live is dropped
  logic final_live;
  assign final_live = final_valid_i && ftq_dist(final_i.ptr, train_q) < tail_age;

  // Range of the entry at the steer pointer. A final record of this cycle only
  // counts from the next cycle on.
  logic                     steer_final;
  logic [BlockLenWidth-1:0] steer_len;
  assign steer_final = final_seen_q[steer_q.idx];
  assign steer_len   = len_q[steer_q.idx];

  // block at the steer stage, and whether it must wait for the cache's tags
  logic block_present;
  tag_t block_tag;
  logic slow_forced;
  logic tags_wait;
  assign block_present = !bypass || (p2_offer_valid_i && !full);
  assign block_tag = bypass ? enq_i.start[TagWidth-1:0] : tag_q[steer_q.idx];
  assign slow_forced = stick_q || (forced_valid_q && steer_q == forced_ptr_q);
  assign tags_wait = !bypass && !uc_tags_ready_i && !slow_forced;

  // P2 offer. With nothing queued, a P2 block with room goes to both paths when
  // both are ready, or to the slow path alone when the micro-op cache is off,
  // the block is a refetch or it faults. Its tags, hits and the late enqueue
  // terms play no part, and the steer pointer moves only if it was enqueued.
  logic p2_fault;
  logic p2_slow;
  logic p2_offer;
  assign p2_fault = enq_i.trans.fault0 != FaultNone || enq_i.trans.fault1 != FaultNone ||
      enq_i.trans.pmp_deny0 || enq_i.trans.pmp_deny1;
  assign p2_slow = !uc_enable_i || (forced_valid_q && tail_q == forced_ptr_q) || p2_fault;
  assign p2_offer = bypass && p2_offer_valid_i && !full && sp_ready_i && (p2_slow || fast_ready_i);
  assign steer_move = bypass ? (steer_any && enq_fire) : steer_any;

  // ---------------------------------------------------------------------------
  // Model update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_q              <= '0;
      commit_q             <= '0;
      steer_q              <= '0;
      tail_q               <= '0;
      tag_q                <= '0;
      final_seen_q         <= '0;
      len_q                <= '0;
      forced_valid_q       <= 1'b0;
      forced_ptr_q         <= '0;
      held_valid_q         <= 1'b0;
      offered_ptr_q        <= '0;
      offered_tag_q        <= '0;
      waited_valid_q       <= 1'b0;
      waited_provisional_q <= 1'b0;
      waited_len_q         <= '0;
      stick_q              <= 1'b0;
      lost_valid_q         <= 1'b0;
      lost_ptr_q           <= '0;
      lost_tag_q           <= '0;
      lost_provisional_q   <= 1'b0;
      lost_len_q           <= '0;
      late_due_q           <= 1'b0;
      late_ptr_q           <= '0;
      late_len_q           <= '0;
      copy_q               <= '0;
      cancel_due_q         <= 1'b0;
      cancel_ptr_q         <= '0;
    end else begin
      ftq_ptr_t steer_next;
      steer_next = steer_move ? ftq_inc(steer_q) : steer_q;

      if (final_live) begin
        final_seen_q[final_i.ptr.idx] <= 1'b1;
        len_q[final_i.ptr.idx]        <= final_i.len;
      end

      // a block enqueued in the squash cycle belongs to the old path
      if (squash_i.valid) begin
        tail_q <= keep_next;
        // ages, because a full queue spans a whole FTQ and ftq_younger cannot tell
        if (ftq_dist(steer_next, train_q) > ftq_dist(keep_next, train_q)) begin
          steer_next = keep_next;
        end
      end else if (enq_fire) begin
        tag_q[tail_q.idx]        <= enq_i.start[TagWidth-1:0];
        final_seen_q[tail_q.idx] <= 1'b0;
        len_q[tail_q.idx]        <= enq_i.len;
        tail_q                   <= ftq_inc(tail_q);
      end
      steer_q <= steer_next;

      if (commit_valid_i) begin
        commit_q <= ftq_inc(commit_i.ptr);
      end
      if (train_fire) begin
        train_q <= ftq_inc(train_q);
      end

      if (cont_valid_i) begin
        forced_valid_q <= 1'b1;
        forced_ptr_q   <= cont_i.ptr;
      end else if (steer_move && steer_q == forced_ptr_q) begin
        forced_valid_q <= 1'b0;
      end

      // A provisional block with its first instruction cached is offered to both
      // paths, and its slow offer may fall with fast_ready_i (doc/ftq.rst, Path
      // choice), so only a block offered to the slow path alone must hold.
      held_valid_q         <= sp_valid_o && !fast_valid_o && !sp_ready_i && !squash_i.valid &&
          !(sp_block_o.provisional && uc_hit_first_i && fast_ready_i);
      offered_ptr_q <= sp_block_o.ptr;
      offered_tag_q <= sp_block_o.start[TagWidth-1:0];

      waited_valid_q <= (sp_valid_o || fast_valid_o) && !steer_any && !squash_i.valid;
      waited_provisional_q <= sp_block_o.provisional;
      waited_len_q <= sp_block_o.len;

      // A provisional block with its first instruction cached goes to both paths
      // and does not stick, even when only its slow offer stands.
      if (squash_i.valid || steer_any) begin
        stick_q <= 1'b0;
      end else if (sp_valid_o && !(!slow_forced && sp_block_o.provisional && uc_hit_first_i)) begin
        stick_q <= 1'b1;
      end

      lost_valid_q       <= tags_wait && !squash_i.valid;
      lost_ptr_q         <= steer_q;
      lost_tag_q         <= block_tag;
      lost_provisional_q <= !steer_final;
      lost_len_q         <= steer_len;

      late_due_q         <= final_live && !bypass && final_i.ptr == steer_q && steer_any;
      late_ptr_q         <= final_i.ptr;
      late_len_q         <= final_i.len;
      if (steer_load_o) begin
        copy_q <= steer_next_o;
      end

      cancel_due_q <= p2_offer && (!enq_fire || squash_i.valid);
      cancel_ptr_q <= tail_q;
    end
  end

  assign train_ptr_o       = train_q;
  assign commit_ptr_o      = commit_q;
  assign steer_ptr_model_o = steer_q;
  assign tail_ptr_o        = tail_q;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Yosys takes only immediate assertions, so the proof checks each expression
  // every cycle out of reset, and simulation checks the same one as a property.
`ifdef FORMAL
  `define CU_FTQ_PROP(__name, __expr) \
  always_comb if (rst_ni) __name : assert (__expr);
`else
  `define CU_FTQ_PROP(__name, __expr) \
  __name : assert property (@(posedge clk_i) disable iff (!rst_ni) (__expr)) \
    else $error("[ASSERT FAILED] %m %s", `"__name`");
`endif

  logic steered;
  logic queued;
  assign steered = sp_valid_o || fast_valid_o;
  assign queued  = steered && !bypass;

  // pointers
  `CU_FTQ_PROP(PointerOrder,
               commit_age <= steer_age && steer_age <= tail_age && tail_age <= FtqDepth)
  `CU_FTQ_PROP(TailPointer, enq_ptr_o == tail_q)
  `CU_FTQ_PROP(SteerPointer, steer_ptr_o == steer_q)
  `CU_FTQ_PROP(SteerNotPastTail, ftq_dist(steer_ptr_o, train_q) <= tail_age)
  `CU_FTQ_PROP(EnqReady, enq_ready_o == !full)

  // steer stage
  logic same_block;
  logic bypass_block;
  logic one_or_both;
  logic held_block;
  logic final_held;
  assign same_block = sp_block_o.ptr == offered_ptr_q;
  assign bypass_block = sp_block_o.provisional && sp_block_o.p2_offer &&
      sp_block_o.start == enq_i.start && sp_block_o.ptr == tail_q;
  assign one_or_both = (sp_fire && !fast_valid_o) || (fast_fire && !sp_valid_o) ||
      (sp_fire && fast_fire && sp_block_o.provisional);
  assign held_block = sp_valid_o && same_block && sp_block_o.start[TagWidth-1:0] == offered_tag_q;
  assign final_held = (sp_valid_o || fast_valid_o || tags_wait) && same_block &&
      !sp_block_o.provisional && sp_block_o.len == waited_len_q;

  `CU_FTQ_PROP(SteerInOrder, !steered || sp_block_o.ptr == steer_q)
  `CU_FTQ_PROP(SteerBypass, !(steered && bypass) || bypass_block)
  `CU_FTQ_PROP(SteerEntry, !queued || sp_block_o.start[TagWidth-1:0] == tag_q[steer_q.idx])
  `CU_FTQ_PROP(SteerProvisional, !queued || sp_block_o.provisional == !steer_final)
  `CU_FTQ_PROP(SteerFinalRange, !(queued && !sp_block_o.provisional) || sp_block_o.len == steer_len)
  `CU_FTQ_PROP(OnePathOrBoth, !steer_any || one_or_both)
  `CU_FTQ_PROP(
      FastOnHit,
      !(fast_valid_o && !bypass) || (sp_block_o.provisional ? uc_hit_first_i : uc_hit_full_i))
  `CU_FTQ_PROP(RefetchSlow, !(forced_valid_q && sp_block_o.ptr == forced_ptr_q) || !fast_valid_o)
  `CU_FTQ_PROP(SlowHold, !held_valid_q || squash_i.valid || held_block)
  `CU_FTQ_PROP(SlowStaysSlow, !held_valid_q || !fast_valid_o)
  `CU_FTQ_PROP(FinalHold,
               !(waited_valid_q && !waited_provisional_q) || squash_i.valid || final_held)
  `CU_FTQ_PROP(
      SteerProgress,
      !(!bypass && !squash_i.valid && sp_ready_i && fast_ready_i && !tags_wait) || steer_any)

  // P2 offer and its cancel
  `CU_FTQ_PROP(P2OfferRule, (steered && bypass) == p2_offer)
  `CU_FTQ_PROP(P2OfferRoom, !(steered && bypass) || !full)
  `CU_FTQ_PROP(
      P2OfferPaths,
      !(steered && bypass) || (sp_fire && fast_valid_o == !p2_slow && (!fast_valid_o || fast_ready_i)))
  `CU_FTQ_PROP(
      OfferCancel,
      offer_cancel_o.valid == cancel_due_q && (!cancel_due_q || offer_cancel_o.ptr == cancel_ptr_q))
  `CU_FTQ_PROP(CancelNotQueued, !offer_cancel_o.valid || ftq_dist(offer_cancel_o.ptr, train_q
               ) >= tail_age)

  // lost tag read
  logic same_lost;
  logic lost_held;
  assign same_lost = sp_block_o.ptr == lost_ptr_q;
  assign lost_held = !bypass && same_lost && sp_block_o.start[TagWidth-1:0] == lost_tag_q &&
      (lost_provisional_q || (!sp_block_o.provisional && sp_block_o.len == lost_len_q));

  `CU_FTQ_PROP(TagsWait, !tags_wait || !(sp_valid_o || fast_valid_o))

  // the offer before the path choice, which reads no hit of the micro-op cache
  `CU_FTQ_PROP(MayValid,
               sp_may_valid_o == (bypass ? block_present : (!squash_i.valid && !tags_wait)))
  `CU_FTQ_PROP(OfferMayValid, !steered || sp_may_valid_o)
  `CU_FTQ_PROP(TagsHold, !lost_valid_q || squash_i.valid || lost_held)

  // Lookup choice. A block at the steer stage that may go this cycle has the block
  // after it looked up, and one that must wait, or an empty stage, has the block
  // that the stage will offer next. Neither depends on a handshake of the cycle.
  logic     offered_ready;
  ftq_ptr_t steer_after;
  logic     after_valid;
  tag_t     after_tag;
  logic     next_valid;
  tag_t     next_tag;
  logic     after_named;
  logic     next_named;
  assign offered_ready = block_present && (uc_tags_ready_i || slow_forced);
  assign steer_after   = ftq_inc(steer_q);

  always_comb begin
    if (bypass) begin
      after_valid = p1_valid_i;
      after_tag   = p1_start_i[TagWidth-1:0];
    end else if (steer_after == tail_q && p2_offer_valid_i) begin
      after_valid = 1'b1;
      after_tag   = enq_i.start[TagWidth-1:0];
    end else if (steer_after == tail_q) begin
      after_valid = p1_valid_i;
      after_tag   = p1_start_i[TagWidth-1:0];
    end else begin
      after_valid = 1'b1;
      after_tag   = tag_q[steer_after.idx];
    end

    if (block_present) begin
      next_valid = 1'b1;
      next_tag   = block_tag;
    end else if (p2_offer_valid_i) begin
      next_valid = 1'b1;
      next_tag   = enq_i.start[TagWidth-1:0];
    end else begin
      next_valid = p1_valid_i;
      next_tag   = p1_start_i[TagWidth-1:0];
    end
  end

  assign after_named = uc_lookup_valid_o == after_valid &&
      (!after_valid || uc_lookup_start_o[TagWidth-1:0] == after_tag);
  assign next_named = uc_lookup_valid_o == next_valid &&
      (!next_valid || uc_lookup_start_o[TagWidth-1:0] == next_tag);

  `CU_FTQ_PROP(LookupAfter, !offered_ready || after_named)
  `CU_FTQ_PROP(LookupNext, offered_ready || next_named)

  // Final records for the paths. A record for a steered block passes in its own
  // cycle, one for a head taken in its arrival cycle follows a cycle later, and
  // none names the block offered in this cycle.
  logic steered_record;
  assign steered_record = final_live && ftq_dist(final_i.ptr, train_q) < steer_age;

  `CU_FTQ_PROP(
      PathFinalLate,
      !late_due_q || (path_final_valid_o && path_final_o.ptr == late_ptr_q && path_final_o.len == late_len_q))
  `CU_FTQ_PROP(
      PathFinalSteered,
      !steered_record || (path_final_valid_o && path_final_o.ptr == final_i.ptr && path_final_o.len == final_i.len))
  `CU_FTQ_PROP(PathFinalNotOffered,
               !(steered && path_final_valid_o) || path_final_o.ptr != sp_block_o.ptr)

  // The micro-op cache's copy names the queued head and its range, or the P2
  // enqueue when nothing is queued.
  `CU_FTQ_PROP(CopyQueued, copy_q.queued == !bypass)
  `CU_FTQ_PROP(
      CopyHead,
      bypass || (copy_q.len == steer_len && copy_q.offset[OffsetTagWidth-1:1] == tag_q[steer_q.idx][OffsetTagWidth-1:1]))

  // Prefetcher read port. A live entry reads as final once its record is written
  // or arrives in this cycle, and then carries the final length.
  int                       pf_age;
  logic                     pf_live;
  logic                     pf_final_now;
  logic                     pf_final;
  logic [BlockLenWidth-1:0] pf_len;
  always_comb begin
    pf_age = int'(pf_idx_i) - int'(train_q.idx);
    if (pf_age < 0) pf_age = pf_age + FtqDepth;
    pf_live = (int'(pf_idx_i) < FtqDepth) && (pf_age < int'(tail_age));
    pf_final_now = final_live && (final_i.ptr.idx == pf_idx_i);
    pf_final = pf_final_now || final_seen_q[pf_idx_i];
    pf_len = pf_final_now ? final_i.len : len_q[pf_idx_i];
  end

  `CU_FTQ_PROP(PrefetchFinal, !pf_live || pf_final_seen_o == pf_final)
  `CU_FTQ_PROP(PrefetchLength, !(pf_live && pf_final) || pf_len_o == pf_len)

  // training walk
  `CU_FTQ_PROP(TrainValid, train_valid_o == (commit_age != 0))
  `CU_FTQ_PROP(TrainInOrder, !train_valid_o || train_o.ptr == train_q)

  `undef CU_FTQ_PROP

endmodule
