`include "cu_assert.svh"

// Return stack: a 32-entry committed stack written at commit and a 32-entry
// speculative store written at P3 and restart. Every push takes the next store
// entry in allocation order and records its address and its position in the
// committed stack's circular order. A pop reads the youngest live entry at the
// position below the top, or the committed stack there when no uncommitted push
// wrote it. The checkpoint names the youngest allocation, so a restart frees
// exactly the entries of the squashed blocks.
module cu_ras
  import cu_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset synchronously in their disable clause,
    // which Verilator reports against the asynchronous flops.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                       p3_valid_i,
    input  ras_op_e                    p3_op_i,
    input  logic      [VaddrWidth-1:0] p3_push_addr_i,
    output logic      [VaddrWidth-1:0] top_addr_o,
    output ras_ckpt_t                  ckpt_o,
    output logic                       full_o,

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
  localparam int unsigned PrefreeWidth = $clog2(FtqDepth + 1);
  localparam logic [RasDepthWidth-1:0] DepthMax = RasDepthWidth'(RasEntries);
  localparam logic [RasPtrWidth-1:0] SpecFull = RasPtrWidth'(RasSpecEntries);

  typedef logic [RasPtrWidth-1:0] ras_ptr_t;
  typedef logic [PosWidth-1:0] ras_pos_t;

  // Speculative store
  logic     [RasSpecEntries-1:0][VaddrWidth-1:0] entry_addr_q;
  ras_pos_t [RasSpecEntries-1:0]                 entry_pos_q;
  ras_pos_t [RasSpecEntries-1:0]                 entry_base_q;

  // Allocation counts and speculative top
  ras_ptr_t                                      alloc_q;
  ras_ptr_t                                      alloc_d;
  ras_ptr_t                                      free_q;
  ras_ptr_t                                      free_d;
  logic     [  PrefreeWidth-1:0]                 prefreed_q;
  logic     [  PrefreeWidth-1:0]                 prefreed_d;
  ras_pos_t                                      base_q;
  ras_pos_t                                      base_d;
  logic     [ RasDepthWidth-1:0]                 depth_q;
  logic     [ RasDepthWidth-1:0]                 depth_d;
  logic     [    VaddrWidth-1:0]                 top_addr_q;
  logic     [    VaddrWidth-1:0]                 top_addr_d;

  // Committed stack
  logic     [    RasEntries-1:0][VaddrWidth-1:0] commit_addr_q;
  ras_pos_t                                      commit_base_q;
  logic     [ RasDepthWidth-1:0]                 commit_depth_q;

  // Youngest entry freed ahead of its commit, still readable until then
  logic                                          victim_valid_q;
  logic                                          victim_valid_d;
  ras_ptr_t                                      victim_count_q;
  ras_pos_t                                      victim_pos_q;
  ras_pos_t                                      victim_base_q;
  logic     [    VaddrWidth-1:0]                 victim_addr_q;

  ras_ptr_t                                      in_use;
  assign in_use = alloc_q - free_q;

  // Restart source. The checkpoint names the youngest allocation before the
  // block. When that entry was already freed, every op between it and the
  // block was a pop, so the committed stack has the same base.
  ras_ptr_t                    restart_newest;
  logic                        restart_newest_live;
  ras_pos_t                    restart_base;
  ras_ptr_t                    restart_alloc;
  ras_ptr_t                    restart_lag;
  ras_ptr_t                    free_restored;
  logic     [PrefreeWidth-1:0] prefreed_restored;

  assign restart_newest = restart_ckpt_i.top_ptr;
  assign restart_newest_live = (ras_ptr_t'(restart_newest - free_q) < in_use);
  always_comb begin
    if (restart_newest_live) begin
      restart_base = entry_base_q[restart_newest[SpecIdxWidth-1:0]];
    end else if (victim_valid_q && (victim_count_q == restart_newest)) begin
      restart_base = victim_base_q;
    end else begin
      restart_base = commit_base_q;
    end
  end
  assign restart_alloc = restart_newest + 1'b1;
  assign restart_lag   = free_q - restart_alloc;

  // A rewind behind the free count only happens over entries freed early by a
  // restart push into a full store, so it returns those.
  logic rewind_behind;
  logic victim_live;

  assign rewind_behind = restart_valid_i && (restart_lag != '0)
      && (restart_lag <= ras_ptr_t'(prefreed_q));
  assign victim_live = victim_valid_q
      && !(rewind_behind && (ras_ptr_t'(victim_count_q - restart_alloc) < restart_lag));

  always_comb begin
    free_restored     = free_q;
    prefreed_restored = prefreed_q;
    if (rewind_behind) begin
      free_restored     = restart_alloc;
      prefreed_restored = prefreed_q - PrefreeWidth'(restart_lag);
    end
  end

  // Operation source
  ras_ptr_t                     src_alloc;
  ras_pos_t                     src_base;
  logic     [RasDepthWidth-1:0] src_depth;
  logic     [   VaddrWidth-1:0] src_top;
  ras_op_e                      src_op;
  logic     [   VaddrWidth-1:0] src_push_addr;

  always_comb begin
    if (restart_valid_i) begin
      src_alloc     = restart_alloc;
      src_base      = restart_base;
      src_depth     = restart_ckpt_i.depth;
      src_top       = restart_ckpt_i.top_addr;
      src_op        = restart_op_i;
      src_push_addr = restart_push_addr_i;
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
  assign live_count = UseWidth'(src_alloc - free_restored);

  always_comb begin
    logic [SpecIdxWidth-1:0] slot;
    pop_found = 1'b0;
    pop_idx   = '0;
    for (int unsigned j = 0; j < RasSpecEntries; j++) begin
      slot = free_restored[SpecIdxWidth-1:0] + SpecIdxWidth'(j);
      if ((UseWidth'(j) < live_count) && (entry_pos_q[slot] == pop_pos)) begin
        pop_found = 1'b1;
        pop_idx   = slot;
      end
    end
  end

  always_comb begin
    if (pop_found) begin
      pop_addr = entry_addr_q[pop_idx];
    end else if (victim_live && (victim_pos_q == pop_pos)) begin
      pop_addr = victim_addr_q;
    end else begin
      pop_addr = commit_addr_q[pop_pos];
    end
  end

  // Apply the operation
  logic                         push;
  logic                         push_prefree;
  ras_pos_t                     push_base;
  logic     [RasDepthWidth-1:0] push_depth;
  ras_ptr_t                     free_op;
  logic     [ PrefreeWidth-1:0] prefreed_op;

  assign push = (src_op == RasPush);
  assign push_depth = (src_depth == DepthMax) ? DepthMax : src_depth + 1'b1;
  assign push_base = (src_depth == DepthMax) ? src_base + 1'b1 : src_base;

  // A restart push into a full store frees the oldest entry ahead of its
  // commit, because the restart cannot wait. Its commit then frees nothing.
  // The youngest entry dropped this way stays readable as the victim.
  assign push_prefree = push && (ras_ptr_t'(src_alloc - free_restored) == SpecFull);
  assign free_op = free_restored + ras_ptr_t'(push_prefree);
  assign prefreed_op = prefreed_restored + PrefreeWidth'(push_prefree);

  always_comb begin
    alloc_d    = src_alloc;
    base_d     = src_base;
    depth_d    = src_depth;
    top_addr_d = src_top;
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

  // Commit
  logic commit_push;
  logic commit_pop;
  logic [RasDepthWidth-1:0] commit_depth_d;
  ras_pos_t commit_base_d;

  assign commit_push = commit_valid_i && (commit_op_i == RasPush);
  assign commit_pop  = commit_valid_i && (commit_op_i == RasPop);

  always_comb begin
    free_d     = free_op;
    prefreed_d = prefreed_op;
    if (commit_push) begin
      if (prefreed_op != '0) begin
        prefreed_d = prefreed_op - 1'b1;
      end else if (alloc_d != free_op) begin
        free_d = free_op + 1'b1;
      end
    end
  end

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

  assign victim_valid_d = push_prefree || (victim_live && (prefreed_d != '0));

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_valid_q <= 1'b0;
      alloc_q        <= '0;
      free_q         <= '0;
      prefreed_q     <= '0;
      base_q         <= '0;
      depth_q        <= '0;
      top_addr_q     <= '0;
      commit_base_q  <= '0;
      commit_depth_q <= '0;
    end else begin
      victim_valid_q <= victim_valid_d;
      alloc_q        <= alloc_d;
      free_q         <= free_d;
      prefreed_q     <= prefreed_d;
      base_q         <= base_d;
      depth_q        <= depth_d;
      top_addr_q     <= top_addr_d;
      commit_base_q  <= commit_base_d;
      commit_depth_q <= commit_depth_d;
    end
  end

  // Stored addresses are data and are only read once written
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_addr_q[src_alloc[SpecIdxWidth-1:0]] <= src_push_addr;
      entry_pos_q[src_alloc[SpecIdxWidth-1:0]]  <= push_base + PosWidth'(push_depth);
      entry_base_q[src_alloc[SpecIdxWidth-1:0]] <= push_base;
    end
    if (push_prefree) begin
      victim_count_q <= free_restored;
      victim_pos_q   <= entry_pos_q[free_restored[SpecIdxWidth-1:0]];
      victim_base_q  <= entry_base_q[free_restored[SpecIdxWidth-1:0]];
      victim_addr_q  <= entry_addr_q[free_restored[SpecIdxWidth-1:0]];
    end
    if (commit_push) begin
      commit_addr_q[commit_base_d+PosWidth'(commit_depth_d)] <= commit_push_addr_i;
    end
  end

  // Outputs
  assign top_addr_o      = top_addr_q;
  assign ckpt_o.top_ptr  = alloc_q - 1'b1;
  assign ckpt_o.depth    = depth_q;
  assign ckpt_o.top_addr = top_addr_q;
  assign full_o          = (in_use == SpecFull);

  // Assertions
  `CU_ASSERT_KNOWN(P3ValidKnown, p3_valid_i)
  `CU_ASSERT_KNOWN(P3OpKnown, p3_valid_i ? p3_op_i : RasNop)
  `CU_ASSERT_KNOWN(RestartValidKnown, restart_valid_i)
  `CU_ASSERT_KNOWN(CommitValidKnown, commit_valid_i)
  `CU_ASSERT_KNOWN(FullKnown, full_o)
  `CU_ASSERT_KNOWN(CountsKnown, {alloc_q, free_q, prefreed_q, base_q, depth_q})
  `CU_ASSERT(NoPushWhenFull, (p3_valid_i && (p3_op_i == RasPush) && !restart_valid_i) |-> !full_o)
  `CU_ASSERT(InUseInRange, in_use <= SpecFull)
  `CU_ASSERT(DepthInRange, depth_q <= DepthMax)
  `CU_ASSERT(CommitDepthInRange, commit_depth_q <= DepthMax)
  `CU_ASSERT(PrefreedInRange, 32'(prefreed_q) <= FtqDepth)
  `CU_ASSERT(RestartDepthInRange, restart_valid_i |-> (restart_ckpt_i.depth <= DepthMax))
  // a checkpoint never lies ahead of the allocations or behind the live ones
  `CU_ASSERT(
      RestartPtrInRange,
      restart_valid_i |-> (ras_ptr_t'(alloc_q - restart_alloc) <= ras_ptr_t'(in_use + ras_ptr_t'(prefreed_q))))
  `CU_ASSERT(VictimNeedsPrefree, victim_valid_q |-> (prefreed_q != '0))
  `CU_ASSERT(CommitPushHasEntry, commit_push |-> ((in_use != '0) || (prefreed_q != '0)))
  `CU_ASSERT(RestartWins, (restart_valid_i && (restart_op_i == RasNop)) |=> ((depth_q == $past
                          (restart_ckpt_i.depth)) && (top_addr_q == $past(restart_ckpt_i.top_addr)
                          ) && (alloc_q == $past(restart_ckpt_i.top_ptr + 1'b1))))
  `CU_COVER(CoverPushAtDepthMax, push && (src_depth == DepthMax))
  `CU_COVER(CoverPopFromCommitted, (src_op == RasPop) && (src_depth > 1) && !pop_found)
  `CU_COVER(CoverRestartPrefree, restart_valid_i && push_prefree)
  `CU_COVER(CoverFull, full_o)
  `CU_COVER(CoverPopFromVictim,
            (src_op == RasPop) && !pop_found && victim_live && (victim_pos_q == pop_pos))

endmodule
