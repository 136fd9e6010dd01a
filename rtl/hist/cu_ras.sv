`include "cu_assert.svh"

// Return stack: a 32-entry committed stack written at commit and a 32-entry
// speculative store written at P3 and restart. Every push takes the next store
// entry in allocation order and records its address and its position in the
// committed stack's circular order. A pop reads the youngest live entry at the
// position below the top, or the committed stack there when no uncommitted push
// wrote it. A restart is registered and applied a cycle later, or later still
// when it pushes into a full store, and P3 is held until it has been applied.
// Commits are registered too and reach the committed stack a cycle later.
module cu_ras
  import cu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                       p3_valid_i,
    input  ras_op_e                    p3_op_i,
    input  logic      [VaddrWidth-1:0] p3_push_addr_i,
    output logic      [VaddrWidth-1:0] top_addr_o,
    output ras_ckpt_t                  ckpt_o,
    output logic                       full_o,
    output logic                       hold_o,

    // guessed return targets of the block entering P3 and of the one staying
    input  logic [VaddrWidth-1:0] cmp_new_addr_i,
    input  logic [VaddrWidth-1:0] cmp_held_addr_i,
    output logic                  top_differs_new_o,
    output logic                  top_differs_held_o,

    input logic                       restart_valid_i,
    input ras_ckpt_t                  restart_ckpt_i,
    input ras_op_e                    restart_op_i,
    input logic      [VaddrWidth-1:0] restart_push_addr_i,

    input logic                     commit_valid_i,
    input ras_op_e                  commit_op_i,
    input logic    [VaddrWidth-1:0] commit_push_addr_i
);

  localparam int unsigned SpecIdxWidth = $clog2(RasSpecEntries);
  localparam int unsigned PosWidth = $clog2(RasEntries);
  // counts of entries in use, 0 to RasSpecEntries
  localparam int unsigned UseWidth = SpecIdxWidth + 1;
  localparam logic [RasDepthWidth-1:0] DepthMax = RasDepthWidth'(RasEntries);
  localparam logic [RasPtrWidth-1:0] SpecFull = RasPtrWidth'(RasSpecEntries);

  typedef logic [RasPtrWidth-1:0] ras_ptr_t;
  typedef logic [PosWidth-1:0] ras_pos_t;

  // Speculative store
  logic      [RasSpecEntries-1:0][VaddrWidth-1:0] entry_addr_q;
  ras_pos_t  [RasSpecEntries-1:0]                 entry_pos_q;
  ras_pos_t  [RasSpecEntries-1:0]                 entry_base_q;

  // Allocation counts and speculative top
  ras_ptr_t                                       alloc_q;
  ras_ptr_t                                       alloc_d;
  ras_ptr_t                                       free_q;
  ras_ptr_t                                       free_d;
  ras_pos_t                                       base_q;
  ras_pos_t                                       base_d;
  logic      [ RasDepthWidth-1:0]                 depth_q;
  logic      [ RasDepthWidth-1:0]                 depth_d;
  logic      [    VaddrWidth-1:0]                 top_addr_q;
  logic      [    VaddrWidth-1:0]                 top_addr_d;

  // Committed stack
  logic      [    RasEntries-1:0][VaddrWidth-1:0] commit_addr_q;
  ras_pos_t                                       commit_base_q;
  logic      [ RasDepthWidth-1:0]                 commit_depth_q;

  // Registered commit
  logic                                           commit_valid_q;
  ras_op_e                                        commit_op_q;
  logic      [    VaddrWidth-1:0]                 commit_push_addr_q;

  // Registered restart
  logic                                           restart_valid_q;
  logic                                           hold_n_q;
  ras_ckpt_t                                      restart_ckpt_q;
  ras_op_e                                        restart_op_q;
  logic      [    VaddrWidth-1:0]                 restart_push_addr_q;

  ras_ptr_t                                       in_use;
  logic                                           full_q;
  assign in_use = alloc_q - free_q;

  // Restart source
  ras_ptr_t restart_newest;
  logic     restart_newest_live;
  ras_pos_t restart_base;
  ras_ptr_t restart_alloc;
  logic     restart_room;
  logic     restart_apply;

  // The restart record arrives late in its cycle, so it only loads flops here.
  // A newer restart replaces one still waiting, since it names the same block
  // or an older one and so squashes the waiting push.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_valid_q <= 1'b0;
    end else if (restart_valid_i) begin
      restart_valid_q <= 1'b1;
    end else if (restart_apply) begin
      restart_valid_q <= 1'b0;
    end
  end

  // The hold output has a flop of its own, so that the many loads of
  // restart_valid_q are not buffered in front of the port. It is stored
  // inverted, with a reset to one, only so that synthesis keeps it apart,
  // because Yosys merges flops of the same type whose inputs are the same.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_n_q <= 1'b1;
    end else if (restart_valid_i) begin
      hold_n_q <= 1'b0;
    end else if (restart_apply) begin
      hold_n_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (restart_valid_i) begin
      restart_ckpt_q      <= restart_ckpt_i;
      restart_op_q        <= restart_op_i;
      restart_push_addr_q <= restart_push_addr_i;
    end
  end

  // The checkpoint names the youngest allocation before the block. When that
  // entry was already freed, every op between it and the block was a pop, so
  // the committed stack has the same base.
  assign restart_newest = restart_ckpt_q.top_ptr;
  assign restart_newest_live = (ras_ptr_t'(restart_newest - free_q) < in_use);
  assign restart_base = restart_newest_live ? entry_base_q[restart_newest[SpecIdxWidth-1:0]] :
      commit_base_q;
  assign restart_alloc = restart_newest + 1'b1;

  // A push waits while the entries live before the block fill the store. Only
  // commits free them, because P3 is held and nothing younger can allocate.
  assign restart_room = (restart_op_q != RasPush) || (ras_ptr_t'(restart_alloc - free_q) != SpecFull);
  assign restart_apply = restart_valid_q && restart_room;

  // Operation source
  ras_ptr_t                     src_alloc;
  ras_pos_t                     src_base;
  logic     [RasDepthWidth-1:0] src_depth;
  logic     [   VaddrWidth-1:0] src_top;
  ras_op_e                      src_op;
  logic     [   VaddrWidth-1:0] src_push_addr;

  always_comb begin
    if (restart_valid_q) begin
      src_alloc     = restart_alloc;
      src_base      = restart_base;
      src_depth     = restart_ckpt_q.depth;
      src_top       = restart_ckpt_q.top_addr;
      src_op        = restart_op_q;
      src_push_addr = restart_push_addr_q;
    end else begin
      src_alloc     = alloc_q;
      src_base      = base_q;
      src_depth     = depth_q;
      src_top       = top_addr_q;
      src_op        = p3_valid_i ? p3_op_i : RasNop;
      src_push_addr = p3_push_addr_i;
    end
  end

  // Pop lookup: the youngest live entry at the new top position, else the
  // committed stack
  logic     [RasDepthWidth-1:0] pop_depth;
  ras_pos_t                     pop_pos;
  logic     [     UseWidth-1:0] live_count;
  logic                         pop_found;
  logic     [ SpecIdxWidth-1:0] pop_idx;
  logic     [   VaddrWidth-1:0] pop_addr;

  assign pop_depth = src_depth - 1'b1;
  assign pop_pos = src_base + PosWidth'(pop_depth);
  assign live_count = UseWidth'(src_alloc - free_q);

  always_comb begin
    logic [SpecIdxWidth-1:0] slot;
    pop_found = 1'b0;
    pop_idx   = '0;
    for (int unsigned j = 0; j < RasSpecEntries; j++) begin
      slot = free_q[SpecIdxWidth-1:0] + SpecIdxWidth'(j);
      if ((UseWidth'(j) < live_count) && (entry_pos_q[slot] == pop_pos)) begin
        pop_found = 1'b1;
        pop_idx   = slot;
      end
    end
  end

  assign pop_addr = pop_found ? entry_addr_q[pop_idx] : commit_addr_q[pop_pos];

  // Apply the operation. A waiting restart changes nothing until it applies.
  logic                         push;
  ras_pos_t                     push_base;
  logic     [RasDepthWidth-1:0] push_depth;

  assign push = (src_op == RasPush) && (!restart_valid_q || restart_room);
  assign push_depth = (src_depth == DepthMax) ? DepthMax : src_depth + 1'b1;
  assign push_base = (src_depth == DepthMax) ? src_base + 1'b1 : src_base;

  always_comb begin
    alloc_d    = src_alloc;
    base_d     = src_base;
    depth_d    = src_depth;
    top_addr_d = src_top;
    if (restart_valid_q && !restart_room) begin
      alloc_d    = alloc_q;
      base_d     = base_q;
      depth_d    = depth_q;
      top_addr_d = top_addr_q;
    end else begin
      unique case (src_op)
        RasPush: begin
          alloc_d    = src_alloc + 1'b1;
          base_d     = push_base;
          depth_d    = push_depth;
          top_addr_d = src_push_addr;
        end
        RasPop: begin
          if (src_depth != '0) begin
            depth_d    = pop_depth;
            // the top at depth 0 is undefined, so keep it known
            top_addr_d = (pop_depth == '0) ? '0 : pop_addr;
          end
        end
        default: ;
      endcase
    end
  end

  // The commit record comes from the FTQ's training walk late in its cycle,
  // so it is registered and applied one cycle later. Until then the call's own
  // store entry stays live with the same address and position, and a pop or a
  // restart reads the same stack as if the commit had been applied.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      commit_op_q    <= RasNop;
    end else begin
      commit_valid_q <= commit_valid_i;
      if (commit_valid_i) begin
        commit_op_q <= commit_op_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      commit_push_addr_q <= commit_push_addr_i;
    end
  end

  // Commit. A committed call frees the oldest live entry, which is always the
  // one that call allocated.
  logic                         commit_push;
  logic                         commit_pop;
  logic     [RasDepthWidth-1:0] commit_depth_d;
  ras_pos_t                     commit_base_d;
  ras_pos_t                     commit_pos;
  logic     [ SpecIdxWidth-1:0] oldest_idx;

  assign commit_push = commit_valid_q && (commit_op_q == RasPush);
  assign commit_pop  = commit_valid_q && (commit_op_q == RasPop);
  assign free_d      = (commit_push && (alloc_d != free_q)) ? free_q + 1'b1 : free_q;

  always_comb begin
    commit_depth_d = commit_depth_q;
    commit_base_d  = commit_base_q;
    if (commit_push) begin
      if (commit_depth_q == DepthMax) begin
        commit_base_d = commit_base_q + 1'b1;
      end else begin
        commit_depth_d = commit_depth_q + 1'b1;
      end
    end else if (commit_pop && (commit_depth_q != '0)) begin
      commit_depth_d = commit_depth_q - 1'b1;
    end
  end

  assign commit_pos = commit_base_d + PosWidth'(commit_depth_d);
  assign oldest_idx = free_q[SpecIdxWidth-1:0];

  // P3 compares a return's guessed target with the top. We compare both
  // candidate guesses with the next top here and register the results, so
  // the predictor's override and enqueue valid never wait for an address
  // compare.
  logic differs_new_q;
  logic differs_held_q;

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      differs_new_q  <= 1'b0;
      differs_held_q <= 1'b0;
      alloc_q        <= '0;
      free_q         <= '0;
      base_q         <= '0;
      depth_q        <= '0;
      top_addr_q     <= '0;
      commit_base_q  <= '0;
      commit_depth_q <= '0;
      full_q         <= 1'b0;
    end else begin
      differs_new_q  <= (top_addr_d != cmp_new_addr_i);
      differs_held_q <= (top_addr_d != cmp_held_addr_i);
      alloc_q        <= alloc_d;
      free_q         <= free_d;
      base_q         <= base_d;
      depth_q        <= depth_d;
      top_addr_q     <= top_addr_d;
      commit_base_q  <= commit_base_d;
      commit_depth_q <= commit_depth_d;
      full_q         <= (ras_ptr_t'(alloc_d - free_d) == SpecFull);
    end
  end

  // Stored addresses are data and are only read once written
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_addr_q[src_alloc[SpecIdxWidth-1:0]] <= src_push_addr;
      entry_pos_q[src_alloc[SpecIdxWidth-1:0]]  <= push_base + PosWidth'(push_depth);
      entry_base_q[src_alloc[SpecIdxWidth-1:0]] <= push_base;
    end
    if (commit_push) begin
      commit_addr_q[commit_pos] <= commit_push_addr_q;
    end
  end

  // Outputs
  assign top_addr_o         = top_addr_q;
  assign ckpt_o.top_ptr     = alloc_q - 1'b1;
  assign ckpt_o.depth       = depth_q;
  assign ckpt_o.top_addr    = top_addr_q;
  // The predictor's P2 enqueue waits on the full flag, so it leaves a flop.
  assign full_o             = full_q;
  assign hold_o             = !hold_n_q;
  assign top_differs_new_o  = differs_new_q;
  assign top_differs_held_o = differs_held_q;

  // Assertions
  `CU_ASSERT_KNOWN(P3ValidKnown, p3_valid_i)
  `CU_ASSERT_KNOWN(P3OpKnown, p3_valid_i ? p3_op_i : RasNop)
  `CU_ASSERT_KNOWN(RestartValidKnown, restart_valid_i)
  `CU_ASSERT_KNOWN(CommitValidKnown, commit_valid_i)
  `CU_ASSERT_KNOWN(FullKnown, full_o)
  `CU_ASSERT_KNOWN(HoldKnown, hold_o)
  `CU_ASSERT(HoldCopyMatches, hold_o == restart_valid_q)
  `CU_ASSERT_KNOWN(CountsKnown, {alloc_q, free_q, base_q, depth_q})
  `CU_ASSERT(NoPushWhenFull, (p3_valid_i && (p3_op_i == RasPush)) |-> !full_o)
  `CU_ASSERT(NoP3WhileHeld, hold_o |-> !p3_valid_i)
  `CU_ASSERT(InUseInRange, in_use <= SpecFull)
  `CU_ASSERT(FullMatchesCount, full_q == (in_use == SpecFull))
  `CU_ASSERT(DepthInRange, depth_q <= DepthMax)
  `CU_ASSERT(CommitDepthInRange, commit_depth_q <= DepthMax)
  `CU_ASSERT(RestartDepthInRange, restart_valid_i |-> (restart_ckpt_i.depth <= DepthMax))
  // a checkpoint never lies ahead of the allocations or behind the live ones
  `CU_ASSERT(RestartPtrInRange, restart_valid_q |-> (ras_ptr_t'(alloc_q - restart_alloc) <= in_use))
  `CU_ASSERT(CommitPushHasEntry, commit_push |-> (alloc_d != free_q))
  // A waiting commit changes no lookup: its call's entry is the oldest live
  // one and matches what the committed stack takes, and a restart that falls
  // back on the committed base never meets a waiting call.
  `CU_ASSERT(
      CommitWaitsInStore,
      commit_push |-> ((in_use != '0) && (entry_pos_q[oldest_idx] == commit_pos) && (entry_addr_q[oldest_idx] == commit_push_addr_q)))
  `CU_ASSERT(RestartBaseSettled, (restart_apply && !restart_newest_live) |-> !commit_push)
  `CU_ASSERT(CommitAppliedNext, commit_valid_i |=> (commit_valid_q && (commit_op_q == $past
                                (commit_op_i))))
  `CU_ASSERT(RestartExact, (restart_apply && (restart_op_q == RasNop)) |=> ((depth_q == $past
                           (restart_ckpt_q.depth)) && (top_addr_q == $past(restart_ckpt_q.top_addr)
                           ) && (alloc_q == $past(restart_alloc))))
  `CU_ASSERT(RestartPushExact,
             (restart_apply && (restart_op_q == RasPush)) |=> ((top_addr_q == $past
             (restart_push_addr_q)) && (alloc_q == $past(restart_alloc + 1'b1))))
  `CU_ASSERT(WaitHoldsState, (restart_valid_q && !restart_room) |=> $stable({alloc_q, depth_q,
                                                                             top_addr_q}))
  `CU_ASSERT(DiffersNewExact, 1'b1 |=> (differs_new_q == (top_addr_q != $past(cmp_new_addr_i))))
  `CU_ASSERT(DiffersHeldExact, 1'b1 |=> (differs_held_q == (top_addr_q != $past(cmp_held_addr_i))))
  `CU_COVER(CoverPushAtDepthMax, push && (src_depth == DepthMax))
  `CU_COVER(CoverPopFromCommitted, (src_op == RasPop) && (src_depth > 1) && !pop_found)
  `CU_COVER(CoverRestartWaits, restart_valid_q && !restart_room)
  `CU_COVER(CoverRestartWaitEnds, restart_valid_q && !restart_room && commit_push)
  `CU_COVER(CoverRestartBehindWait, restart_valid_i && restart_valid_q && !restart_room)
  `CU_COVER(CoverFull, full_o)
  `CU_COVER(CoverCommitBesideRestart, commit_push && restart_apply)
  `CU_COVER(CoverPopOfWaitingCommit,
            (src_op == RasPop) && pop_found && (pop_idx == oldest_idx) && commit_push)

endmodule
