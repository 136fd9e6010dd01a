`include "cu_assert.svh"

// Fetch target queue. P2 enqueues each predicted block at the tail and P3
// overwrites its range a cycle later with the final prediction. The steer stage
// hands blocks in order to the micro-op cache or the slow path from a head
// register that copies the entry at the steer pointer, or offers the P2 block in
// its own cycle when nothing older is queued. Redirects read and annotate entries
// by pointer, and committed entries are walked one a cycle into training.
module cu_ftq
  import cu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // P2 enqueue and P3 final record
    input  logic       p2_offer_valid_i,
    input  logic       enq_valid_i,
    input  ftq_enq_t   enq_i,
    output logic       enq_ready_o,
    output ftq_ptr_t   enq_ptr_o,
    input  logic       final_valid_i,
    input  ftq_final_t final_i,

    // steer stage
    output logic         sp_valid_o,
    output logic         sp_may_valid_o,
    input  logic         sp_ready_i,
    output fetch_block_t sp_block_o,
    output logic         fast_valid_o,
    input  logic         fast_ready_i,
    output logic         steer_valid_o,
    output logic         steer_fire_o,
    input  logic         uc_enable_i,

    // a P2 offer that was not enqueued, dropped by every path in this cycle
    output offer_cancel_t offer_cancel_o,

    // final records for the paths, never one for a block in its steer cycle
    output logic       path_final_valid_o,
    output ftq_final_t path_final_o,

    // the micro-op cache's copy of the block offered next cycle
    output logic       steer_load_o,
    output steer_cmp_t steer_next_o,

    // micro-op cache lookup of the block steered next cycle, and its result
    input  logic                            p1_valid_i,
    input  logic           [VaddrWidth-1:0] p1_start_i,
    output logic                            uc_lookup_valid_o,
    output logic           [VaddrWidth-1:0] uc_lookup_start_o,
    input  logic                            uc_tags_ready_i,
    input  logic                            uc_hit_first_i,
    input  logic                            uc_hit_full_i,
    input  logic                            cont_valid_i,
    input  cont_redirect_t                  cont_i,

    // prefetcher read port
    input  logic     [    FtqIdxWidth-1:0] pf_idx_i,
    output logic     [PageOffsetWidth-1:0] pf_offset_o,
    output logic     [  BlockLenWidth-1:0] pf_len_o,
    output trans_t                         pf_trans_o,
    output logic                           pf_final_seen_o,
    output ftq_ptr_t                       steer_ptr_o,

    // recovery
    input  ftq_ptr_t   rd_ptr_i,
    output ftq_entry_t rd_entry_o,
    input  squash_t    squash_i,
    input  logic       resolve_valid_i,
    input  ftq_ptr_t   resolve_ptr_i,
    input  resolve_t   resolve_i,

    // commit and training
    input  logic                     commit_valid_i,
    input  commit_t                  commit_i,
    output logic                     train_valid_o,
    output train_t                   train_o,
    input  logic                     train_ready_i,
    output logic                     ras_commit_valid_o,
    output ras_op_e                  ras_commit_op_o,
    output logic    [VaddrWidth-1:0] ras_commit_addr_o
);

  localparam int unsigned AgeWidth = FtqIdxWidth + 1;
  localparam int unsigned InsnBytes = 2 * ParcelBytes;
  // byte offset of the instruction after a branch, up to one full-size past the block
  localparam int unsigned ReturnOffsetWidth = BlockOffsetWidth + 2;

  // oldest live entry first: train, commit, steer, tail
  ftq_ptr_t train_ptr_q, train_ptr_d;
  ftq_ptr_t commit_ptr_q, commit_ptr_d;
  ftq_ptr_t steer_ptr_q, steer_ptr_d;
  ftq_ptr_t tail_ptr_q, tail_ptr_d;

  // The prediction metadata is kept in its own array: each array stays under
  // the synthesis limit on flop memories, and the metadata is written only by
  // the final record.
  typedef struct packed {
    logic [VaddrWidth-1:0]    start;
    logic [BlockLenWidth-1:0] len;
    br_slot_t [NumSlots-1:0]  slots;
    logic                     taken;
    logic                     taken_slot;
    logic [VaddrWidth-1:0]    target;
    trans_t                   trans;
    hist_ckpt_t               hist;
    ras_ckpt_t                ras;
    resolve_t                 resolve;
  } body_t;

  body_t                     entries_q    [FtqDepth];
  pred_meta_t                meta_q       [FtqDepth];
  logic       [FtqDepth-1:0] final_seen_q;
  logic       [FtqDepth-1:0] final_seen_d;

  logic       [AgeWidth-1:0] occupancy;
  logic       [AgeWidth-1:0] commit_age;
  logic       [AgeWidth-1:0] steer_age;
  logic                      full;
  logic                      full_q;
  logic                      enq_fire;
  logic                      final_fire;
  logic                      steer_fire;
  logic                      train_fire;
  logic       [FtqDepth-1:0] enq_we;
  logic       [FtqDepth-1:0] final_we;
  logic       [FtqDepth-1:0] resolve_we;

  // The tail of a full queue is exactly 48 entries ahead of the train pointer,
  // which ftq_younger does not count as younger. Pointers are therefore ordered
  // by their age from the train pointer.
  function automatic logic [AgeWidth-1:0] ptr_age(ftq_ptr_t ptr, ftq_ptr_t base);
    logic [AgeWidth:0] diff;
    diff = {1'b0, (ptr.wrap != base.wrap) ? AgeWidth'(FtqDepth) : AgeWidth'(0)}
        + (AgeWidth + 1)'(ptr.idx) - (AgeWidth + 1)'(base.idx);
    if (diff[AgeWidth]) begin
      diff = diff + (AgeWidth + 1)'(2 * FtqDepth);
    end
    return diff[AgeWidth-1:0];
  endfunction

  // The record's pointer and override flag only steer the write, so the
  // function leaves them unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ftq_entry_t apply_final(ftq_entry_t entry, ftq_final_t fin);
    ftq_entry_t result;
    result            = entry;
    result.len        = fin.len;
    result.slots      = fin.slots;
    result.taken      = fin.taken;
    result.taken_slot = fin.taken_slot;
    result.target     = fin.target;
    result.meta       = fin.meta;
    result.ras        = fin.ras;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ftq_entry_t entry_of(body_t body, pred_meta_t meta);
    ftq_entry_t entry;
    entry.start      = body.start;
    entry.len        = body.len;
    entry.slots      = body.slots;
    entry.taken      = body.taken;
    entry.taken_slot = body.taken_slot;
    entry.target     = body.target;
    entry.trans      = body.trans;
    entry.hist       = body.hist;
    entry.meta       = meta;
    entry.ras        = body.ras;
    entry.resolve    = body.resolve;
    return entry;
  endfunction

  // Occupancy and handshakes
  assign occupancy = ptr_age(tail_ptr_q, train_ptr_q);
  assign commit_age = ptr_age(commit_ptr_q, train_ptr_q);
  assign steer_age = ptr_age(steer_ptr_q, train_ptr_q);
  // P2 reads the ready late in its cycle to move P1, so full leaves a flop
  assign full = full_q;

  assign enq_ready_o = !full;
  assign enq_ptr_o = tail_ptr_q;
  assign enq_fire = enq_valid_i && enq_ready_o;

  // A final record for a block squashed since its enqueue is dropped rather than
  // written into a dead entry.
  assign final_fire = final_valid_i && (ptr_age(final_i.ptr, train_ptr_q) < occupancy);

  // Write enables
  always_comb begin
    for (int unsigned i = 0; i < FtqDepth; i++) begin
      enq_we[i]     = enq_fire && (tail_ptr_q.idx == FtqIdxWidth'(i));
      final_we[i]   = final_fire && (final_i.ptr.idx == FtqIdxWidth'(i));
      resolve_we[i] = resolve_valid_i && (resolve_ptr_i.idx == FtqIdxWidth'(i));
    end
  end

  // Entry storage, not reset
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < FtqDepth; i++) begin
      if (enq_we[i]) begin
        entries_q[i].start      <= enq_i.start;
        entries_q[i].len        <= enq_i.len;
        entries_q[i].slots      <= enq_i.slots;
        entries_q[i].taken      <= enq_i.taken;
        entries_q[i].taken_slot <= enq_i.taken_slot;
        entries_q[i].target     <= enq_i.target;
        entries_q[i].trans      <= enq_i.trans;
        entries_q[i].hist       <= enq_i.hist;
        entries_q[i].resolve    <= '0;
      end
      if (final_we[i]) begin
        entries_q[i].len        <= final_i.len;
        entries_q[i].slots      <= final_i.slots;
        entries_q[i].taken      <= final_i.taken;
        entries_q[i].taken_slot <= final_i.taken_slot;
        entries_q[i].target     <= final_i.target;
        entries_q[i].ras        <= final_i.ras;
        meta_q[i]               <= final_i.meta;
      end
      if (resolve_we[i]) begin
        entries_q[i].resolve <= resolve_i;
      end
    end
  end

  assign final_seen_d = (final_seen_q & ~enq_we) | final_we;

  // Steer head. The entry at the steer pointer is kept in head_q, so that the
  // offered block and the micro-op cache's copy of it come from registers. The
  // head is loaded from the entry after it in the cycle it leaves, and takes a
  // final record for its own pointer in place.
  fetch_block_t head_q;
  fetch_block_t head_d;
  logic         head_valid_q;
  logic         head_valid_d;
  logic         head_load;
  logic         head_match;
  logic         head_final_now;
  fetch_block_t enq_block;
  ftq_ptr_t     after_ptr;
  body_t        after_body;

  // The checkpoints and the resolve record stay in the entry, so the function
  // leaves them unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fetch_block_t block_of(body_t body, ftq_ptr_t ptr, logic final_seen);
    fetch_block_t block;
    block.ptr         = ptr;
    block.provisional = !final_seen;
    block.p2_offer    = 1'b0;
    block.start       = body.start;
    block.len         = body.len;
    block.slots       = body.slots;
    block.taken       = body.taken;
    block.taken_slot  = body.taken_slot;
    block.target      = body.target;
    block.trans       = body.trans;
    return block;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    enq_block.ptr         = tail_ptr_q;
    enq_block.provisional = 1'b1;
    enq_block.p2_offer    = 1'b1;
    enq_block.start       = enq_i.start;
    enq_block.len         = enq_i.len;
    enq_block.slots       = enq_i.slots;
    enq_block.taken       = enq_i.taken;
    enq_block.taken_slot  = enq_i.taken_slot;
    enq_block.target      = enq_i.target;
    enq_block.trans       = enq_i.trans;
  end

  assign head_match = head_valid_q && (final_i.ptr == steer_ptr_q);
  assign head_final_now = final_fire && head_match;

  // Next head
  always_comb begin
    fetch_block_t after;
    after_ptr  = ftq_inc(steer_ptr_q);
    after_body = entries_q[after_ptr.idx];
    after      = block_of(after_body, after_ptr, final_seen_q[after_ptr.idx]);
    if (final_we[after_ptr.idx]) begin
      after = block_final(after, final_i);
    end
    if (after_ptr == tail_ptr_q) begin
      after = enq_block;
    end

    if (!head_valid_q) begin
      head_d = enq_block;
    end else if (steer_fire) begin
      head_d = after;
    end else if (head_final_now) begin
      head_d = block_final(head_q, final_i);
    end else begin
      head_d = head_q;
    end
    head_d.p2_offer = 1'b0;
  end

  assign head_valid_d = (steer_ptr_d != tail_ptr_d);
  assign head_load = !head_valid_q || steer_fire || head_final_now || squash_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= head_valid_d;
    end
  end

  // head data is only read under head_valid_q
  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= head_d;
    end
  end

  // micro-op cache copy of the next head
  assign steer_load_o = head_load;
  assign steer_next_o.queued = head_valid_d;
  assign steer_next_o.offset = head_d.start[PageOffsetWidth-1:1];
  assign steer_next_o.len = head_d.len;
  assign steer_next_o.ppn0 = head_d.trans.ppn0;
  assign steer_next_o.crosses = head_d.trans.crosses;
  assign steer_next_o.ppn1 = head_d.trans.ppn1;
  assign steer_next_o.fault   = (head_d.trans.fault0 != FaultNone) ||
      (head_d.trans.fault1 != FaultNone) || head_d.trans.pmp_deny0 || head_d.trans.pmp_deny1;

  // Final records for the paths. A record for the head is taken into the head
  // and never passed on in its own cycle, because a path may take the head in
  // that cycle with its guessed range. If the head does go, the record follows
  // it a cycle later from late_q. Any other record passes straight through,
  // and in a cycle with a late record it is always one for a block that has
  // not been steered yet, which no path holds.
  logic       late_valid_q;
  ftq_final_t late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q <= 1'b0;
    end else begin
      late_valid_q <= head_final_now && steer_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_final_now) begin
      late_q <= final_i;
    end
  end

  assign path_final_valid_o = late_valid_q || (final_valid_i && !head_match);
  assign path_final_o = late_valid_q ? late_q : final_i;

  // Offered block. When nothing older is queued the P2 block goes out in its
  // own cycle, provisional like a head that has no final record yet.
  logic     steer_valid;
  logic     head_offer;
  logic     head_fire;
  logic     force_slow;
  logic     choose_fast;
  logic     tags_wait;
  logic     dual;
  logic     force_q;
  ftq_ptr_t force_ptr_q;
  logic     stick_slow_q;

  assign sp_block_o = head_valid_q ? head_q : enq_block;

  // P2 offer. It reads only P2's registered valid, full_q, the paths' readies,
  // the enable and the force bits, never the micro-op cache's hit, the squash or
  // the late enqueue terms. It goes to both paths, or to the slow path alone when
  // the micro-op cache is off, the block is a refetch or its translation faults.
  logic p2_present;
  logic p2_slow_only;
  logic p2_offer;
  logic p2_fault;

  assign p2_present = !head_valid_q && p2_offer_valid_i && !full_q;
  assign p2_fault = (enq_i.trans.fault0 != FaultNone) || (enq_i.trans.fault1 != FaultNone) ||
      enq_i.trans.pmp_deny0 || enq_i.trans.pmp_deny1;
  assign p2_slow_only = !uc_enable_i || (force_q && (force_ptr_q == tail_ptr_q)) || p2_fault;
  assign p2_offer = p2_present && sp_ready_i && (p2_slow_only || fast_ready_i);

  // Path choice of the head. A provisional block goes fast when its first
  // instruction is cached, a final block only when its whole range is. A block
  // refused by the queue's continuity check, and a block already offered to the
  // slow path alone, stay on the slow path.
  assign force_slow = stick_slow_q || (force_q && (steer_ptr_q == force_ptr_q));
  assign choose_fast = !force_slow && (head_q.provisional ? uc_hit_first_i : uc_hit_full_i);
  assign tags_wait = !force_slow && !uc_tags_ready_i;

  // A provisional fast-path head goes to both paths at once, so the slow path reads the cache
  // while P3 decides, and each path is offered it only when the other can take it too. No head
  // is offered in a squash cycle, as a path would keep a block that the squash drops.
  // sp_may_valid_o is the offer before the path choice. The instruction cache times its fills
  // on it, so that nothing behind the micro-op cache's hit reaches the fill in this cycle.
  assign dual = choose_fast && head_q.provisional;
  assign head_offer = head_valid_q && !squash_i.valid && !tags_wait;
  assign steer_valid = head_valid_q || p2_present;
  assign sp_may_valid_o = head_offer || p2_present;
  assign sp_valid_o = (head_offer && (!choose_fast || (dual && fast_ready_i))) || p2_offer;
  assign fast_valid_o = (head_offer && choose_fast && (!dual || sp_ready_i)) ||
      (p2_offer && !p2_slow_only);
  assign steer_valid_o = steer_valid;
  assign head_fire = head_valid_q && ((sp_valid_o && sp_ready_i) || (fast_valid_o && fast_ready_i));

  // The steer pointer passes a P2 offer only when the block was enqueued too.
  // Otherwise the offer is cancelled in the next cycle from a register, so the
  // late terms of the enqueue never reach the paths in the offer cycle.
  offer_cancel_t offer_cancel_q;

  assign steer_fire   = head_fire || (p2_offer && enq_fire);
  assign steer_fire_o = steer_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_cancel_q <= '0;
    end else begin
      offer_cancel_q.valid <= p2_offer && (!enq_fire || squash_i.valid);
      offer_cancel_q.ptr   <= tail_ptr_q;
    end
  end

  assign offer_cancel_o = offer_cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_q      <= 1'b0;
      force_ptr_q  <= '0;
      stick_slow_q <= 1'b0;
    end else begin
      if (cont_valid_i) begin
        force_q     <= 1'b1;
        force_ptr_q <= cont_i.ptr;
      end else if (steer_fire && (steer_ptr_q == force_ptr_q)) begin
        force_q <= 1'b0;
      end

      if (squash_i.valid || steer_fire) begin
        stick_slow_q <= 1'b0;
      end else if (head_offer && sp_valid_o && !dual) begin
        stick_slow_q <= 1'b1;
      end
    end
  end

  // Tag read for the next cycle. The lookup moves on to the block after the
  // offered one once that block has its tags or is forced slow, and otherwise
  // names the block offered next if nothing fires. It must not follow
  // steer_fire, as that would close a loop through the cache's hit outputs
  // into its own tag address.
  logic                  lookup_next;
  logic                  tags_move;
  logic                  after_is_tail;
  logic                  next_valid;
  logic [VaddrWidth-1:0] next_start;
  logic                  wait_valid;
  logic [VaddrWidth-1:0] wait_start;

  assign tags_move = uc_tags_ready_i || force_slow;
  assign lookup_next = steer_valid && tags_move;
  assign after_is_tail = (after_ptr == tail_ptr_q);

  // The tag ready comes back from the cache behind the P2 valid, so it picks
  // last and the P2 valid only chooses between P2's and P1's start. The P2
  // valid here is the registered one, so a block that P2 then fails to enqueue
  // may be named, which only wastes the read. Without a head, a P2 block that
  // the full queue refuses is named whatever the tags say, as nothing is
  // offered then.
  always_comb begin
    if (!head_valid_q) begin
      next_valid = p1_valid_i || (p2_offer_valid_i && full);
      next_start = (p2_offer_valid_i && full) ? enq_i.start : p1_start_i;
      wait_valid = p2_offer_valid_i || p1_valid_i;
      wait_start = p2_offer_valid_i ? enq_i.start : p1_start_i;
    end else begin
      next_valid = !after_is_tail || p2_offer_valid_i || p1_valid_i;
      next_start = !after_is_tail ? after_body.start : p2_offer_valid_i ? enq_i.start : p1_start_i;
      wait_valid = 1'b1;
      wait_start = head_q.start;
    end
  end

  assign uc_lookup_valid_o = tags_move ? next_valid : wait_valid;
  assign uc_lookup_start_o = tags_move ? next_start : wait_start;

  // Redirect read port
  always_comb begin
    rd_entry_o = entry_of(entries_q[rd_ptr_i.idx], meta_q[rd_ptr_i.idx]);
    if (final_fire && (final_i.ptr == rd_ptr_i)) begin
      rd_entry_o = apply_final(rd_entry_o, final_i);
    end
  end

  // Prefetcher read port. We merge a final record of this cycle into the
  // entries ahead of the read mux, so the index still passes a single mux.
  logic [     FtqDepth-1:0] pf_seen;
  logic [BlockLenWidth-1:0] pf_len  [FtqDepth];

  assign pf_offset_o     = entries_q[pf_idx_i].start[PageOffsetWidth-1:0];
  assign pf_len_o        = pf_len[pf_idx_i];
  assign pf_trans_o      = entries_q[pf_idx_i].trans;
  assign pf_final_seen_o = pf_seen[pf_idx_i];
  assign steer_ptr_o     = steer_ptr_q;

  always_comb begin
    for (int unsigned i = 0; i < FtqDepth; i++) begin
      pf_seen[i] = final_seen_q[i] || final_we[i];
      pf_len[i]  = final_we[i] ? final_i.len : entries_q[i].len;
    end
  end

  // Training walk
  assign train_valid_o = (train_ptr_q != commit_ptr_q);
  assign train_o.ptr = train_ptr_q;
  assign train_o.entry = entry_of(entries_q[train_ptr_q.idx], meta_q[train_ptr_q.idx]);
  assign train_fire = train_valid_o && train_ready_i;

  // Return-stack operation of a committed block. A resolve record decides,
  // and a resolved return has left the block whatever its taken bit says.
  // The fields a record or an enqueue writes in this cycle are merged first.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ras_op_e exit_op(body_t body, logic enq_here, logic final_here,
                                      logic resolve_here, ftq_enq_t enq, ftq_final_t fin,
                                      resolve_t res);
    br_slot_t slot;
    br_type_e exit_type;
    logic     exit_taken;

    if (enq_here) begin
      body.slots      = enq.slots;
      body.taken      = enq.taken;
      body.taken_slot = enq.taken_slot;
      body.resolve    = '0;
    end
    if (final_here) begin
      body.slots      = fin.slots;
      body.taken      = fin.taken;
      body.taken_slot = fin.taken_slot;
    end
    if (resolve_here) begin
      body.resolve = res;
    end

    slot = body.slots[body.taken_slot];
    if (body.resolve.valid) begin
      exit_type  = body.resolve.br_type;
      exit_taken = body.resolve.taken || (body.resolve.br_type == BrRet);
    end else begin
      exit_type  = slot.valid ? slot.br_type : BrNone;
      exit_taken = body.taken;
    end

    exit_op = RasNop;
    if (exit_taken) begin
      unique case (exit_type)
        BrCall, BrIndCall: exit_op = RasPush;
        BrRet:             exit_op = RasPop;
        default:           exit_op = RasNop;
      endcase
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The operation of the entry at the train pointer is kept in a flop, so the
  // commit valid toward the return stack does not pass the entry select. Both
  // entries the pointer can name next are read, and the handshake picks.
  ras_op_e  train_op_q;
  ras_op_e  stay_op;
  ras_op_e  move_op;
  ftq_ptr_t train_after;

  assign train_after = ftq_inc(train_ptr_q);
  assign stay_op = exit_op(
      entries_q[train_ptr_q.idx],
      enq_we[train_ptr_q.idx],
      final_we[train_ptr_q.idx],
      resolve_we[train_ptr_q.idx],
      enq_i,
      final_i,
      resolve_i
  );
  assign move_op = exit_op(
      entries_q[train_after.idx],
      enq_we[train_after.idx],
      final_we[train_after.idx],
      resolve_we[train_after.idx],
      enq_i,
      final_i,
      resolve_i
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_op_q <= RasNop;
    end else begin
      train_op_q <= train_fire ? move_op : stay_op;
    end
  end

  // Committed exit for the return stack
  always_comb begin
    logic [ BlockOffsetWidth-1:0] exit_offset;
    logic                         exit_rvc;
    logic [ReturnOffsetWidth-1:0] return_offset;

    if (train_o.entry.resolve.valid) begin
      exit_offset = train_o.entry.resolve.offset;
      exit_rvc    = train_o.entry.resolve.rvc;
    end else begin
      exit_offset = train_o.entry.slots[train_o.entry.taken_slot].offset;
      exit_rvc    = train_o.entry.slots[train_o.entry.taken_slot].rvc;
    end

    return_offset = ReturnOffsetWidth'({exit_offset, 1'b0})
        + (exit_rvc ? ReturnOffsetWidth'(ParcelBytes) : ReturnOffsetWidth'(InsnBytes));
    ras_commit_addr_o = train_o.entry.start + VaddrWidth'(return_offset);
  end

  assign ras_commit_op_o = train_op_q;
  assign ras_commit_valid_o = train_fire && (train_op_q != RasNop);

  // Pointer updates
  always_comb begin
    ftq_ptr_t keep_next;
    keep_next    = ftq_inc(squash_i.keep_ptr);

    tail_ptr_d   = enq_fire ? ftq_inc(tail_ptr_q) : tail_ptr_q;
    steer_ptr_d  = steer_fire ? ftq_inc(steer_ptr_q) : steer_ptr_q;
    commit_ptr_d = commit_valid_i ? ftq_inc(commit_i.ptr) : commit_ptr_q;
    train_ptr_d  = train_fire ? ftq_inc(train_ptr_q) : train_ptr_q;

    // a squash drops this cycle's enqueue too, it belongs to the old path
    if (squash_i.valid) begin
      tail_ptr_d = keep_next;
      if (ptr_age(steer_ptr_d, train_ptr_q) > ptr_age(keep_next, train_ptr_q)) begin
        steer_ptr_d = keep_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_ptr_q  <= '0;
      commit_ptr_q <= '0;
      steer_ptr_q  <= '0;
      tail_ptr_q   <= '0;
      final_seen_q <= '0;
      full_q       <= 1'b0;
    end else begin
      train_ptr_q  <= train_ptr_d;
      commit_ptr_q <= commit_ptr_d;
      steer_ptr_q  <= steer_ptr_d;
      tail_ptr_q   <= tail_ptr_d;
      final_seen_q <= final_seen_d;
      full_q       <= (ptr_age(tail_ptr_d, train_ptr_d) == AgeWidth'(FtqDepth));
    end
  end

  // a squash drops the same blocks in the queue whether or not it clears the slow path
  logic unused_squash;
  assign unused_squash = squash_i.all;

  // the train entry after the pointer is read by index only
  logic unused_train_wrap;
  assign unused_train_wrap = train_after.wrap;

  // Assertions
  `CU_ASSERT(OccupancyBound, occupancy <= AgeWidth'(FtqDepth))
  `CU_ASSERT(FullMatchesOccupancy, full_q == (occupancy == AgeWidth'(FtqDepth)))
  `CU_ASSERT(NoEnqWhenFull, enq_fire |-> !full)
  `CU_ASSERT(PtrOrder, (commit_age <= steer_age) && (steer_age <= occupancy))
  `CU_ASSERT(FinalNotThisCycle, final_valid_i |-> (final_i.ptr != tail_ptr_q))
  `CU_ASSERT(ResolveLive, resolve_valid_i |-> (ptr_age(resolve_ptr_i, train_ptr_q) < occupancy))
  `CU_ASSERT(RedirectReadLive, squash_i.valid |-> (ptr_age(rd_ptr_i, train_ptr_q) < occupancy))
  `CU_ASSERT(SquashWithinQueue,
             squash_i.valid |-> ((ptr_age(ftq_inc(squash_i.keep_ptr), train_ptr_q
             ) >= commit_age) && (ptr_age(ftq_inc(squash_i.keep_ptr), train_ptr_q) <= occupancy)))
  `CU_ASSERT(CommitInOrder, commit_valid_i |-> ((ptr_age(ftq_inc(commit_i.ptr), train_ptr_q
                            ) >= commit_age) && (ptr_age(ftq_inc(commit_i.ptr), train_ptr_q
                            ) <= steer_age)))

  // A provisional block may be replaced by its final range while it waits,
  // so only its identity is held; a final block is held whole. A squash in the
  // next cycle withdraws the offer.
  `CU_ASSERT(
      SpBlockStable,
      (sp_valid_o && !sp_ready_i && !squash_i.valid && !sp_block_o.provisional && !dual) |=> (squash_i.valid || (sp_valid_o && $stable
      (sp_block_o))))
  `CU_ASSERT(
      SpBlockIdentityStable,
      (sp_valid_o && !sp_ready_i && !squash_i.valid && !dual) |=> (squash_i.valid || (sp_valid_o && $stable
      (sp_block_o.ptr) && $stable(sp_block_o.start))))
  `CU_ASSERT_STABLE_HS(TrainStable, train_valid_o, train_ready_i, train_o)
  `CU_ASSERT(TrainOpIsEntry, train_valid_o |-> (train_op_q == exit_op(entries_q[train_ptr_q.idx],
                                                                      1'b0, 1'b0, 1'b0, enq_i,
                                                                      final_i, resolve_i)))
  `CU_ASSERT_KNOWN(SpValidKnown, sp_valid_o)
  `CU_ASSERT_KNOWN(SpMayValidKnown, sp_may_valid_o)
  `CU_ASSERT_KNOWN(EnqReadyKnown, enq_ready_o)
  `CU_ASSERT_KNOWN(TrainValidKnown, train_valid_o)
  `CU_ASSERT_KNOWN(RasCommitValidKnown, ras_commit_valid_o)

  `CU_ASSERT(DualTakesBoth, (head_fire && dual) |-> (sp_ready_i && fast_ready_i))
  `CU_ASSERT(NoHeadInSquash, (squash_i.valid && head_valid_q) |-> !sp_valid_o && !fast_valid_o)
  `CU_ASSERT(FastOnlyChosen, (fast_valid_o && head_valid_q) |-> choose_fast)
  `CU_ASSERT(NoFastWhenForced, fast_valid_o |-> !force_slow)
  `CU_ASSERT(
      NoFastFault,
      fast_valid_o |-> (sp_block_o.trans.fault0 == FaultNone) && (sp_block_o.trans.fault1 == FaultNone) && !sp_block_o.trans.pmp_deny0 && !sp_block_o.trans.pmp_deny1)

  `CU_ASSERT(
      LookupWaitingBlock,
      (steer_valid && !lookup_next) |-> (uc_lookup_valid_o && (uc_lookup_start_o == sp_block_o.start)))

  // Steer head
  `CU_ASSERT(HeadValid, head_valid_q == (steer_ptr_q != tail_ptr_q))
  `CU_ASSERT(HeadIsEntry, head_valid_q |-> (head_q == block_of(
                          entries_q[steer_ptr_q.idx], steer_ptr_q, final_seen_q[steer_ptr_q.idx])))
  `CU_ASSERT(HeadLoadCovers, (head_valid_d != head_valid_q) |-> head_load)

  // A path takes an entry's final range, or a provisional block whose record
  // reaches the paths in a later cycle.
  `CU_ASSERT(
      SteerFinalRange,
      ((sp_valid_o || fast_valid_o) && !sp_block_o.provisional) |-> (head_valid_q && final_seen_q[steer_ptr_q.idx] && (sp_block_o.len == entries_q[steer_ptr_q.idx].len)))
  `CU_ASSERT(
      NoFinalInSteerCycle,
      (sp_valid_o || fast_valid_o) |-> !(path_final_valid_o && (path_final_o.ptr == steer_ptr_q)))
  `CU_ASSERT(LateFinalFollows,
             (steer_fire && head_final_now) |=> (path_final_valid_o && (path_final_o.ptr == $past
             (steer_ptr_q))))
  `CU_ASSERT(SteeredFinalPassed,
             (final_fire && (ptr_age(final_i.ptr, train_ptr_q
             ) < steer_age)) |-> (path_final_valid_o && (path_final_o == final_i)))

  // P2 offer
  `CU_ASSERT(EnqWithinOffer, enq_valid_i |-> p2_offer_valid_i)
  `CU_ASSERT(P2OfferRoom, p2_offer |-> !full_q)
  `CU_ASSERT(P2OfferOnlyWithoutHead, (!head_valid_q && (sp_valid_o || fast_valid_o)) |-> p2_offer)
  `CU_ASSERT(P2OfferTaken, p2_offer |-> sp_ready_i && (fast_valid_o ? fast_ready_i : p2_slow_only))
  `CU_ASSERT(P2OfferNoFinal, p2_offer |-> sp_block_o.provisional && sp_block_o.p2_offer)
  `CU_ASSERT(CancelNotQueued, offer_cancel_o.valid |-> (ptr_age(offer_cancel_o.ptr, train_ptr_q
                              ) >= occupancy))
  `CU_ASSERT(CancelOnlyOffer, offer_cancel_o.valid |-> $past(p2_offer))
  `CU_ASSERT_KNOWN(OfferCancelKnown, offer_cancel_o.valid)

  `CU_COVER(P2OfferBoth, p2_offer && !p2_slow_only)
  `CU_COVER(P2OfferSlowOnly, p2_offer && p2_slow_only)
  `CU_COVER(P2OfferCancelOverride, p2_offer && !enq_valid_i && !squash_i.valid)
  `CU_COVER(P2OfferCancelRedirect, p2_offer && squash_i.valid)
  `CU_COVER(P2HeldFastBusy, p2_present && !p2_slow_only && sp_ready_i && !fast_ready_i)
  `CU_COVER(P2HeldSlowBusy, p2_present && !sp_ready_i)
  `CU_COVER(P2HeldFull, !head_valid_q && p2_offer_valid_i && full_q)

  `CU_COVER(CoverFull, full)
  `CU_COVER(CoverLookupAhead, lookup_next && !steer_fire)
  `CU_COVER(CoverDual, head_fire && dual)
  `CU_COVER(CoverDualWaitsSlow, head_offer && dual && fast_ready_i && !sp_ready_i)
  `CU_COVER(CoverTagsWait, head_valid_q && tags_wait)
  `CU_COVER(CoverProvisionalTaken, steer_fire && (steer_ptr_q == tail_ptr_q))
  `CU_COVER(CoverLateFinal, steer_fire && head_final_now)
  `CU_COVER(CoverHeadFinalWaits, head_final_now && !steer_fire)
  `CU_COVER(CoverHeadFromEnq, steer_fire && head_valid_q && after_is_tail && enq_fire)
  `CU_COVER(CoverSquashWrap, squash_i.valid && (squash_i.keep_ptr.wrap != tail_ptr_q.wrap))
  `CU_COVER(CoverRasCommitPush, ras_commit_valid_o && (ras_commit_op_o == RasPush))
  `CU_COVER(CoverRasCommitPop, ras_commit_valid_o && (ras_commit_op_o == RasPop))

endmodule
