`include "cu_assert.svh"

// Micro-op queue. Blocks reserve placeholders at the tail in FTQ order, from the slow
// path at predecode and from the fast path with all their micro-ops at once. The
// decoders fill slow-path placeholders in any order, and up to eight filled entries
// leave from the head each cycle, stopping at the first unfilled one. Entries are
// interleaved over eight cu_uopq_bank instances by index, so each delivery lane reads
// one bank. At allocation we also check that a block starts where the previous one
// fell through to, and refuse it when it does not.
module cu_uopq
  import cu_pkg::*;
  import cu_uopq_pkg::*;
#(
    localparam int unsigned EvUopsWidth = $clog2(DeliverWidth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        alloc_valid_i,
    output logic        alloc_ready_o,
    input  uopq_alloc_t alloc_i,
    output uopq_ptr_t   alloc_slot_o,

    input  logic                           fast_valid_i,
    output logic                           fast_ready_o,
    input  uopq_alloc_t                    fast_i,
    input  uop_t        [MaxBlockUops-1:0] fast_uops_i,

    input logic        [DecodeWriteWidth-1:0] wr_valid_i,
    input uopq_write_t [DecodeWriteWidth-1:0] wr_i,

    input squash_t squash_i,

    output logic           cont_valid_o,
    output cont_redirect_t cont_o,

    // next block to allocate, whose predecessor is final
    output ftq_ptr_t next_ptr_o,

    output logic [DeliverWidth-1:0] deliver_valid_o,
    output uop_t [DeliverWidth-1:0] deliver_uop_o,
    input  logic                    deliver_ready_i,

    output logic [EvUopsWidth-1:0] ev_uops_o,
    output logic                   ev_idle_o
);

  localparam int unsigned PtrWidth = UopqIdxWidth + 1;
  // wide enough for a whole block in a queue smaller than one
  localparam int unsigned RoomWidth = (PtrWidth > BlockUopCntWidth ? PtrWidth : BlockUopCntWidth) + 1;
  // room a block waits for; a queue smaller than the largest block (the formal
  // harness's) also checks the count
  localparam bit CountFree = UopqDepth >= MaxBlockUops;
  localparam int unsigned BlockRoom = CountFree ? MaxBlockUops : UopqDepth;

  function automatic logic [PtrWidth-1:0] ptr_bits(uopq_ptr_t ptr);
    return {ptr.wrap, ptr.idx};
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  uopq_ptr_t                  head_q;
  uopq_ptr_t                  tail_q;
  logic      [ UopqDepth-1:0] filled_q;
  logic                       stop_q;
  logic                       prev_ft_q;
  logic      [VaddrWidth-1:0] prev_exit_q;
  logic                       last_valid_q;
  ftq_ptr_t                   last_ptr_q;
  ftq_ptr_t                   next_ptr_q;
  uopq_ptr_t                  tail_after_q [FtqDepth];

  logic      [  PtrWidth-1:0] used;
  logic      [  PtrWidth-1:0] room;

  assign used = ptr_bits(tail_q) - ptr_bits(head_q);
  assign room = PtrWidth'(UopqDepth) - used;

  // ---------------------------------------------------------------------------
  // Allocation and continuity check
  // ---------------------------------------------------------------------------
  // Both paths offer blocks, and only the one holding the next block in FTQ order
  // is served, so placeholders stay in FTQ order whichever path is ahead.
  logic        slow_next;
  logic        fast_next;
  uopq_alloc_t alloc;
  logic        alloc_valid;
  logic        slow_mismatch;
  logic        fast_mismatch;
  logic        mismatch;
  logic        slow_room_ok;
  logic        fast_room_ok;
  logic        room_ok;
  logic        alloc_drop;
  logic        alloc_fire;
  logic        fast_fire;

  assign slow_next = alloc_valid_i && (alloc_i.ptr == next_ptr_q);
  assign fast_next = fast_valid_i && (fast_i.ptr == next_ptr_q);
  assign alloc = fast_next ? fast_i : alloc_i;
  assign alloc_valid = slow_next || fast_next;

  // Both paths find the count with the prediction check late in the cycle, and
  // their ready runs back into their own stage advance, so the ready waits for
  // room for the largest block and never looks at the count. The count only sets
  // the tail.
  assign slow_mismatch = prev_ft_q && (alloc_i.first_pc != prev_exit_q);
  assign fast_mismatch = prev_ft_q && (fast_i.first_pc != prev_exit_q);
  assign mismatch = fast_next ? fast_mismatch : slow_mismatch;
  assign slow_room_ok = (RoomWidth'(room) >= RoomWidth'(BlockRoom)) &&
      (CountFree || (RoomWidth'(room) >= RoomWidth'(alloc_i.count))) && !slow_mismatch;
  assign fast_room_ok = (RoomWidth'(room) >= RoomWidth'(BlockRoom)) &&
      (CountFree || (RoomWidth'(room) >= RoomWidth'(fast_i.count))) && !fast_mismatch;
  assign room_ok = fast_next ? fast_room_ok : slow_room_ok;
  assign alloc_ready_o = slow_next && slow_room_ok;
  assign fast_ready_o = fast_next && fast_room_ok;
  assign alloc_slot_o = tail_q;
  assign cont_valid_o = alloc_valid && mismatch;
  assign cont_o.ptr = alloc.ptr;

  // fast_next already steers the write, and each path's first PC is checked apart
  logic unused_alloc;
  assign unused_alloc = ^{alloc.from_fast, alloc.first_pc};

  assign alloc_drop = squash_i.valid && (squash_i.all || ftq_younger(alloc.ptr, squash_i.keep_ptr));
  assign alloc_fire = alloc_valid && room_ok && !alloc_drop;
  assign fast_fire = alloc_fire && fast_next;

  // Placeholders of this allocation. Both paths mark the first BlockRoom entries
  // after the tail, which the ready has checked are free, so nothing here waits
  // for the late count. A fast block writes its lanes there and marks them
  // filled, a slow block clears the marks. Entries past the count lie outside
  // the queue.
  logic [UopqDepth-1:0]                     slow_mask;
  logic [UopqDepth-1:0]                     fast_mask;
  logic [UopqDepth-1:0][UopqFastGroups-1:0] fast_hit;

  always_comb begin
    for (int i = 0; i < UopqDepth; i++) begin
      logic [UopqIdxWidth-1:0] distance;
      distance = UopqIdxWidth'(i) - tail_q.idx;
      slow_mask[i] = alloc_fire && !fast_next && (RoomWidth'(distance) < RoomWidth'(BlockRoom));
      fast_mask[i] = fast_fire && (RoomWidth'(distance) < RoomWidth'(BlockRoom));
      for (int g = 0; g < UopqFastGroups; g++) begin
        fast_hit[i][g] = fast_mask[i] && ((distance >> UopqBankWidth) == UopqIdxWidth'(g));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fast lanes by bank
  // ---------------------------------------------------------------------------
  // Lane l of a fast block lands in bank (tail + l) mod 8, so bank b takes lane
  // (b - tail) mod 8 of every group of eight lanes, and an entry picks among these
  // groups by its distance from the tail. The banks select their own lanes with a
  // one-hot offset, and only the flags are selected here.
  logic        [   UopqBanks-1:0][     UopqBanks-1:0] fast_offset;
  uopq_entry_t [MaxBlockUops-1:0]                     fast_entry;
  uopq_flags_t [   UopqBanks-1:0][UopqFastGroups-1:0] fast_flags;

  always_comb begin
    uopq_flags_t [UopqFastGroups*UopqBanks-1:0] lane_flags;
    for (int l = 0; l < MaxBlockUops; l++) begin
      fast_entry[l] = uopq_entry(fast_uops_i[l]);
    end
    for (int l = 0; l < UopqFastGroups * UopqBanks; l++) begin
      lane_flags[l] = (l < MaxBlockUops) ?
          {fast_uops_i[l].pred_taken, fast_uops_i[l].block_end} : '0;
    end
    for (int b = 0; b < UopqBanks; b++) begin
      logic [UopqBankWidth-1:0] offset;
      offset = UopqBankWidth'(b) - tail_q.idx[UopqBankWidth-1:0];
      for (int k = 0; k < UopqBanks; k++) begin
        fast_offset[b][k] = offset == UopqBankWidth'(k);
      end
      for (int g = 0; g < UopqFastGroups; g++) begin
        fast_flags[b][g] = '0;
        for (int k = 0; k < UopqBanks; k++) begin
          fast_flags[b][g] = fast_flags[b][g] |
              (lane_flags[g*UopqBanks+k] & {$bits(uopq_flags_t) {fast_offset[b][k]}});
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry writes
  // ---------------------------------------------------------------------------
  // Every entry keeps all eight decoder lanes as sources, because the decoders may
  // skip fast blocks between slow ones and so write any eight allocated entries. A
  // fast block takes only free entries and the decoders only allocated ones
  // (FastWriteAlone), so the banks merge the sources without priority.
  uopq_entry_t [DecodeWriteWidth-1:0]                       lane_entry;
  logic        [       UopqDepth-1:0][DecodeWriteWidth-1:0] slow_hit;

  always_comb begin
    for (int w = 0; w < DecodeWriteWidth; w++) begin
      lane_entry[w] = uopq_entry(wr_i[w].uop);
    end
    for (int i = 0; i < UopqDepth; i++) begin
      for (int w = 0; w < DecodeWriteWidth; w++) begin
        slow_hit[i][w] = wr_valid_i[w] && (wr_i[w].slot.idx == UopqIdxWidth'(i));
      end
    end
  end

  // row selects by bank
  logic        [UopqBanks-1:0][UopqBankRows-1:0][DecodeWriteWidth-1:0] slow_row;
  logic        [UopqBanks-1:0][UopqBankRows-1:0][  UopqFastGroups-1:0] fast_row;
  logic        [UopqBanks-1:0][UopqBankRows-1:0]                       read_row;
  uopq_entry_t [UopqBanks-1:0]                                         read_entry;

  always_comb begin
    for (int b = 0; b < UopqBanks; b++) begin
      for (int r = 0; r < UopqBankRows; r++) begin
        slow_row[b][r] = slow_hit[r*UopqBanks+b];
        fast_row[b][r] = fast_hit[r*UopqBanks+b];
      end
    end
  end

  for (genvar b = 0; b < UopqBanks; b++) begin : g_bank
    cu_uopq_bank u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .slow_entry_i (lane_entry),
        .slow_row_i   (slow_row[b]),
        .fast_entry_i (fast_entry),
        .fast_offset_i(fast_offset[b]),
        .fast_row_i   (fast_row[b]),
        .read_row_i   (read_row[b]),
        .read_entry_o (read_entry[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Late flags of a fast block
  // ---------------------------------------------------------------------------
  // A fast block's predicted-taken and block-end flags come out of the cache's
  // prediction check at the end of the cycle, so they are registered here with
  // the block's placeholders, already sorted by bank, and written into the flag
  // array one cycle after the allocation. In that cycle delivery takes them from
  // the register, so a fast block still leaves in the cycle after its allocation.
  uopq_flags_t [   UopqDepth-1:0]                     flags_q;
  uopq_flags_t [   UopqBanks-1:0][UopqFastGroups-1:0] late_flags_q;
  logic        [   UopqDepth-1:0]                     late_mask_q;
  logic        [UopqIdxWidth-1:0]                     late_tail_q;
  uopq_flags_t [   UopqDepth-1:0]                     flags_d;
  logic        [   UopqDepth-1:0]                     flags_write;

  function automatic uopq_flags_t late_flags(uopq_flags_t [UopqFastGroups-1:0] flags,
                                             logic [UopqIdxWidth-1:0] distance);
    uopq_flags_t picked;
    picked = '0;
    for (int g = 0; g < UopqFastGroups; g++) begin
      if ((distance >> UopqBankWidth) == UopqIdxWidth'(g)) picked = flags[g];
    end
    return picked;
  endfunction

  // a decoder write wins over the late flags
  always_comb begin
    for (int i = 0; i < UopqDepth; i++) begin
      flags_d[i] = late_flags(late_flags_q[i%UopqBanks], UopqIdxWidth'(i) - late_tail_q);
      for (int w = 0; w < DecodeWriteWidth; w++) begin
        if (slow_hit[i][w]) begin
          flags_d[i] = '{pred_taken: wr_i[w].uop.pred_taken, block_end: wr_i[w].uop.block_end};
        end
      end
      flags_write[i] = (slow_hit[i] != '0) || late_mask_q[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Delivery
  // ---------------------------------------------------------------------------
  // bank b reads the row of entry head + ((b - head) mod 8), then lanes rotate
  logic       [UopqBanks-1:0][UopqIdxWidth-1:0] bank_idx;
  uopq_read_t [UopqBanks-1:0]                   bank_read;

  always_comb begin
    for (int b = 0; b < UopqBanks; b++) begin
      logic [UopqBankWidth-1:0] offset;
      offset = UopqBankWidth'(b) - head_q.idx[UopqBankWidth-1:0];
      bank_idx[b] = head_q.idx + UopqIdxWidth'(offset);
      for (int r = 0; r < UopqBankRows; r++) begin
        read_row[b][r] = (bank_idx[b] >> UopqBankWidth) == UopqIdxWidth'(r);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < UopqBanks; b++) begin
      logic        late;
      uopq_flags_t stored;
      bank_read[b] = '0;
      bank_read[b].entry = read_entry[b];
      late = 1'b0;
      stored = '0;
      for (int r = 0; r < UopqBankRows; r++) begin
        bank_read[b].filled = bank_read[b].filled | (filled_q[r*UopqBanks+b] && read_row[b][r]);
        late = late | (late_mask_q[r*UopqBanks+b] && read_row[b][r]);
        stored = stored | (flags_q[r*UopqBanks+b] & {$bits(uopq_flags_t) {read_row[b][r]}});
      end
      bank_read[b].flags = late ? late_flags(late_flags_q[b], bank_idx[b] - late_tail_q) : stored;
    end
  end

  // banks back into lane order, a barrel rotate by the head
  uopq_read_t [DeliverWidth-1:0] lane_read;

  always_comb begin
    uopq_read_t [DeliverWidth-1:0] moved;
    lane_read = bank_read;
    for (int s = 0; s < UopqBankWidth; s++) begin
      for (int n = 0; n < DeliverWidth; n++) begin
        moved[n] = head_q.idx[s] ? lane_read[(n+(1<<s))%DeliverWidth] : lane_read[n];
      end
      lane_read = moved;
    end
  end

  logic [EvUopsWidth-1:0] deliver_count;
  logic                   deliver_fault;

  always_comb begin
    logic open;
    open = !stop_q;
    deliver_count = '0;
    deliver_fault = 1'b0;
    for (int n = 0; n < DeliverWidth; n++) begin
      deliver_uop_o[n] = uopq_uop(lane_read[n].entry, lane_read[n].flags);
      deliver_valid_o[n] = open && (PtrWidth'(n) < used) && lane_read[n].filled;
      open = deliver_valid_o[n] && (lane_read[n].entry.uclass != UcFault);
      if (deliver_valid_o[n]) begin
        deliver_count = deliver_count + 1'b1;
        deliver_fault = deliver_fault || (lane_read[n].entry.uclass == UcFault);
      end
    end
  end

  assign ev_uops_o = deliver_ready_i ? deliver_count : '0;
  assign ev_idle_o = deliver_ready_i && (deliver_valid_o == '0);

  // ---------------------------------------------------------------------------
  // Pointers and squash
  // ---------------------------------------------------------------------------
  uopq_ptr_t                   head_d;
  uopq_ptr_t                   tail_d;
  ftq_ptr_t                    next_ptr_d;
  logic                        restore;
  logic                        table_write_q;
  logic      [FtqIdxWidth-1:0] table_idx_q;

  // A partial squash that drops allocated blocks moves the tail back to the end of
  // the kept block. The end is recorded from the tail in the cycle after the
  // allocation, which is in time because a restore never keeps the block that
  // was allocated last.
  assign restore = squash_i.valid && !squash_i.all && last_valid_q && ftq_younger(
      last_ptr_q, squash_i.keep_ptr
  );

  always_comb begin
    head_d = head_q;
    if (deliver_ready_i) begin
      head_d = uopq_ptr_t'(ptr_bits(head_q) + PtrWidth'(deliver_count));
    end

    tail_d = tail_q;
    if (alloc_fire) begin
      tail_d = uopq_ptr_t'(ptr_bits(tail_q) + PtrWidth'(alloc.count));
    end
    if (restore) begin
      tail_d = tail_after_q[squash_i.keep_ptr.idx];
    end
    if (squash_i.valid && squash_i.all) begin
      tail_d = head_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      filled_q      <= '0;
      stop_q        <= 1'b0;
      prev_ft_q     <= 1'b0;
      prev_exit_q   <= '0;
      last_valid_q  <= 1'b0;
      last_ptr_q    <= '0;
      next_ptr_q    <= '0;
      table_write_q <= 1'b0;
      late_mask_q   <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      table_write_q <= alloc_fire;
      late_mask_q <= fast_mask;

      for (int i = 0; i < UopqDepth; i++) begin
        if (fast_mask[i]) begin
          filled_q[i] <= 1'b1;
        end else if (slow_mask[i]) begin
          filled_q[i] <= 1'b0;
        end
      end
      for (int w = 0; w < DecodeWriteWidth; w++) begin
        if (wr_valid_i[w]) begin
          filled_q[wr_i[w].slot.idx] <= 1'b1;
        end
      end

      if (squash_i.valid && squash_i.all) begin
        stop_q <= 1'b0;
      end else if (deliver_ready_i && deliver_fault) begin
        stop_q <= 1'b1;
      end

      // The continuity record of a dropped block is lost, so the check is skipped for
      // the next block rather than risk a false redirect.
      if (squash_i.valid && squash_i.all) begin
        prev_ft_q    <= 1'b0;
        last_valid_q <= 1'b0;
      end else if (restore) begin
        prev_ft_q  <= 1'b0;
        last_ptr_q <= squash_i.keep_ptr;
      end else if (alloc_fire) begin
        prev_ft_q    <= alloc.fell_through;
        prev_exit_q  <= alloc.exit_pc;
        last_valid_q <= 1'b1;
        last_ptr_q   <= alloc.ptr;
      end

      // next block to allocate, kept in step with the FTQ's steer pointer
      if (squash_i.valid && (squash_i.all || ftq_younger(
              next_ptr_d, ftq_inc(squash_i.keep_ptr)
          ))) begin
        next_ptr_q <= ftq_inc(squash_i.keep_ptr);
      end else begin
        next_ptr_q <= next_ptr_d;
      end
    end
  end

  assign next_ptr_d = alloc_fire ? ftq_inc(alloc.ptr) : next_ptr_q;
  assign next_ptr_o = next_ptr_q;

  // flags, late flags and the block table need no reset
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < UopqDepth; i++) begin
      if (flags_write[i]) begin
        flags_q[i] <= flags_d[i];
      end
    end
    for (int b = 0; b < UopqBanks; b++) begin
      for (int g = 0; g < UopqFastGroups; g++) begin
        late_flags_q[b][g] <= fast_flags[b][g];
      end
    end
    late_tail_q <= tail_q.idx;
    if (alloc_fire) begin
      table_idx_q <= alloc.ptr.idx;
    end
    if (table_write_q) begin
      tail_after_q[table_idx_q] <= tail_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CU_ASSERT_KNOWN(AllocReadyKnown, alloc_ready_o)
  `CU_ASSERT_KNOWN(ContValidKnown, cont_valid_o)
  `CU_ASSERT_KNOWN(DeliverValidKnown, deliver_valid_o)
  `CU_ASSERT(UsedInRange, used <= PtrWidth'(UopqDepth))
  `CU_ASSERT(AllocCountMax, alloc_valid_i |-> alloc_i.count <= BlockUopCntWidth'(MaxBlockUops))
  `CU_ASSERT(FastCountMax, fast_valid_i |-> fast_i.count <= BlockUopCntWidth'(MaxBlockUops))
  `CU_ASSERT(AllocNoOverflow, alloc_fire |-> used + PtrWidth'(alloc.count) <= PtrWidth'(UopqDepth))
  `CU_ASSERT(AllocSlowFlag, alloc_valid_i |-> !alloc_i.from_fast)
  `CU_ASSERT(AllocFastFlag, fast_valid_i |-> fast_i.from_fast)
  `CU_ASSERT(OnePathAtHead, !(slow_next && fast_next))
  `CU_ASSERT(PathsHoldDistinctBlocks,
             !(alloc_valid_i && fast_valid_i && (alloc_i.ptr == fast_i.ptr)))
  `CU_ASSERT(AllocInFtqOrder, alloc_fire |-> (alloc.ptr == next_ptr_q))
  `CU_ASSERT(AllocTakesFree, alloc_fire |-> used + PtrWidth'(BlockRoom) <= PtrWidth'(UopqDepth))
  `CU_ASSERT(DeliverContiguous, $onehot0(deliver_valid_o + 1'b1))
  `CU_ASSERT(DeliverWithinQueue, PtrWidth'(deliver_count) <= used)
  // the late flags land on entries that no decoder writes in the same cycle
  for (genvar w = 0; w < DecodeWriteWidth; w++) begin : g_late_check
    `CU_ASSERT(LateFlagsAlone, wr_valid_i[w] |-> !late_mask_q[wr_i[w].slot.idx])
  end
  `CU_ASSERT_KNOWN(LateMaskKnown, late_mask_q)
  for (genvar w = 0; w < DecodeWriteWidth; w++) begin : g_fast_check
    `CU_ASSERT(FastWriteAlone, wr_valid_i[w] |-> !fast_mask[wr_i[w].slot.idx])
  end
  `CU_ASSERT(RestoreWithinQueue, restore |-> (ptr_bits(tail_after_q[squash_i.keep_ptr.idx]
                                 ) - ptr_bits(head_d)) <= used)

  for (genvar w = 0; w < DecodeWriteWidth; w++) begin : g_write_check
    `CU_ASSERT(WriteAllocated, wr_valid_i[w] |-> (ptr_bits(wr_i[w].slot) - ptr_bits(head_q)) < used)
    `CU_ASSERT(WriteUnfilled, wr_valid_i[w] |-> !filled_q[wr_i[w].slot.idx])
    for (genvar v = w + 1; v < DecodeWriteWidth; v++) begin : g_pair
      `CU_ASSERT(WriteDistinct,
                 wr_valid_i[w] && wr_valid_i[v] |-> wr_i[w].slot.idx != wr_i[v].slot.idx)
    end
  end

  for (genvar n = 1; n < DeliverWidth; n++) begin : g_order_check
    `CU_ASSERT(DeliverInOrder,
               deliver_valid_o[n] |-> !ftq_younger(deliver_uop_o[n-1].ftq, deliver_uop_o[n].ftq))
    `CU_ASSERT(NothingPastFault, deliver_valid_o[n] |-> deliver_uop_o[n-1].uclass != UcFault)
  end

  // Slot indices wrap by overflow here and in the decoders' cracked halves, so a
  // depth that is not a power of two would lose entries.
  if (UopqDepth != (1 << UopqIdxWidth)) begin : g_depth_check
    $error("cu_uopq: the depth must be a power of two");
  end
  if (UopqDepth < UopqBanks) begin : g_bank_check
    $error("cu_uopq: the depth must cover one row of banks");
  end

  `CU_COVER(QueueFull, used == PtrWidth'(UopqDepth))
  `CU_COVER(DeliverEight, deliver_ready_i && deliver_valid_o[DeliverWidth-1])
  `CU_COVER(ContinuityRefused, cont_valid_o)
  `CU_COVER(FastAllocated, fast_fire)
  `CU_COVER(FastWaitsForSlow, fast_valid_i && !fast_next && alloc_valid_i)
  `CU_COVER(FastSeventeen, fast_fire && (fast_i.count == BlockUopCntWidth'(MaxBlockUops)))

endmodule
