// Unit testbench of the micro-op queue
module cu_tb_uopq;
  import cu_pkg::*;

  localparam int unsigned DefaultSeed = 32'd23;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned EvUopsWidth = $clog2(DeliverWidth + 1);
  // cycles the queue may refuse a block that fits before we call it stuck
  localparam int unsigned ReadyGrace = 2;

  typedef logic [VaddrWidth-1:0] addr_t;

  typedef struct {
    ftq_ptr_t ptr;
    int unsigned first;
    int unsigned count;
    addr_t first_pc;
    bit fault_last;
  } block_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic alloc_valid_i;
  logic alloc_ready_o;
  uopq_alloc_t alloc_i;
  uopq_ptr_t alloc_slot_o;
  // fast-path allocation port, idle here
  logic fast_valid_i = 1'b0;
  logic fast_ready_o;
  uopq_alloc_t fast_i = '0;
  uop_t [MaxBlockUops-1:0] fast_uops_i = '0;
  logic [DecodeWriteWidth-1:0] wr_valid_i;
  uopq_write_t [DecodeWriteWidth-1:0] wr_i;
  squash_t squash_i;
  logic cont_valid_o;
  cont_redirect_t cont_o;
  ftq_ptr_t next_ptr_o;
  logic [DeliverWidth-1:0] deliver_valid_o;
  uop_t [DeliverWidth-1:0] deliver_uop_o;
  logic deliver_ready_i;
  logic [EvUopsWidth-1:0] ev_uops_o;
  logic ev_idle_o;

  cu_uopq dut (.*);

  // Model state
  int unsigned head, tail;
  bit tail_known;
  bit filled[UopqDepth];
  uop_t data[UopqDepth];
  block_t blocks[$];
  bit rec_valid, rec_fell;
  addr_t rec_exit;
  bit stopped;

  // Stimulus state
  ftq_ptr_t next_ptr;
  addr_t next_pc;
  bit next_fell;
  int unsigned cycle = 0;
  int unsigned refused_cycles = 0;
  int unsigned delivered = 0;
  int unsigned seen_cont = 0;
  int unsigned seen_full = 0;
  int unsigned seen_fault_stop = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  DeliverContiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((deliver_valid_o + 1'b1) & deliver_valid_o) == '0)
  else $fatal(1, "lanes not contiguous: %b", deliver_valid_o);
  LanesHoldWhileStalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|deliver_valid_o && !deliver_ready_i && !squash_i.valid) |=>
      ((deliver_valid_o & $past(
      deliver_valid_o
  )) == $past(
      deliver_valid_o
  )))
  else $fatal(1, "a stalled lane was withdrawn");

  function automatic uopq_ptr_t to_ptr(int unsigned count);
    return uopq_ptr_t'(count % (2 * UopqDepth));
  endfunction

  function automatic int unsigned used();
    return tail_known ? tail - head : 0;
  endfunction

  function automatic uop_t rand_uop(bit fault);
    uop_t u;
    for (int i = 0; i < $bits(uop_t); i += 32) u = (u << 32) | $bits(uop_t)'($urandom());
    u.uclass = fault ? UcFault : uop_class_e'($urandom() % 17);
    return u;
  endfunction

  // Micro-op for a slot, with the block's pointer and an offset that grows in program order
  function automatic uop_t slot_uop(int unsigned slot);
    uop_t u = rand_uop(0);
    foreach (blocks[b]) begin
      if (slot >= blocks[b].first && slot < blocks[b].first + blocks[b].count) begin
        int unsigned k = slot - blocks[b].first;
        u = rand_uop(blocks[b].fault_last && k == blocks[b].count - 1);
        u.ftq = blocks[b].ptr;
        u.offset = BlockOffsetWidth'(k < BlockParcels ? k : BlockParcels - 1);
        u.pc = Xlen'(blocks[b].first_pc) + Xlen'(2 * u.offset);
        u.crack_idx = k >= BlockParcels;
        u.crack_last = k >= BlockParcels;
      end
    end
    return u;
  endfunction

  function automatic ftq_ptr_t ptr_add(ftq_ptr_t p, int n);
    for (int i = 0; i < n; i++) p = ftq_inc(p);
    return p;
  endfunction

  // Lanes the model expects from the registered state
  function automatic int expected_lanes();
    int n = 0;
    if (stopped || !tail_known) return 0;
    while (n < DeliverWidth && head + n < tail && filled[(head+n)%UopqDepth]) begin
      n++;
      if (data[(head+n-1)%UopqDepth].uclass == UcFault) break;
    end
    return n;
  endfunction

  task automatic idle();
    alloc_valid_i = 1'b0;
    alloc_i = '0;
    wr_valid_i = '0;
    wr_i = '0;
    squash_i = '0;
    deliver_ready_i = 1'b0;
  endtask

  task automatic model_reset();
    tail_known = 0;
    head = 0;
    tail = 0;
    blocks.delete();
    rec_valid = 0;
    stopped = 0;
    refused_cycles = 0;
  endtask

  task automatic do_reset(int unsigned cycles = 3);
    idle();
    @(negedge clk_i);
    #1 rst_ni = 1'b0;
    idle();
    model_reset();
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // Block request for the next allocation, chained to the last one unless told otherwise
  function automatic uopq_alloc_t make_block(int count, bit fell, bit break_chain = 0);
    uopq_alloc_t a;
    a.ptr = next_ptr;
    a.count = BlockUopCntWidth'(count);
    a.first_pc = (next_fell && !break_chain) ? next_pc : {$urandom(), $urandom()} & ~48'h1;
    if (break_chain && next_fell && a.first_pc == next_pc) a.first_pc ^= 48'h40;
    a.exit_pc = a.first_pc + 48'(2 * (1 + $urandom() % 16));
    a.fell_through = fell;
    a.from_fast = 1'b0;
    return a;
  endfunction

  // One clock: check the outputs against the model, then apply the cycle to the model
  task automatic tick();
    int n;
    bit mismatch, take;
    int kept;
    #1;
    n = expected_lanes();
    for (int i = 0; i < DeliverWidth; i++) begin
      if (deliver_valid_o[i] !== (i < n))
        $fatal(
            1, "lane %0d valid %b, expected %0d lanes (cycle %0d)", i, deliver_valid_o[i], n, cycle
        );
      if (i < n && deliver_uop_o[i] !== data[(head+i)%UopqDepth])
        $fatal(
            1,
            "lane %0d delivered %h, expected %h (cycle %0d)",
            i,
            deliver_uop_o[i],
            data[(head+i)%UopqDepth],
            cycle
        );
    end
    if (ev_uops_o != EvUopsWidth'(deliver_ready_i ? n : 0))
      $fatal(1, "ev_uops %0d with %0d lanes (cycle %0d)", ev_uops_o, n, cycle);
    if (ev_idle_o !== (deliver_ready_i && n == 0))
      $fatal(1, "ev_idle %b (cycle %0d)", ev_idle_o, cycle);

    // the paths' early redirects wait for this pointer
    if (!squash_i.valid && next_ptr_o !== next_ptr)
      $fatal(1, "next_ptr_o %h, expected %h (cycle %0d)", next_ptr_o, next_ptr, cycle);

    mismatch = alloc_valid_i && rec_valid && rec_fell && alloc_i.first_pc != rec_exit;
    if (mismatch) begin
      if (alloc_ready_o) $fatal(1, "continuity mismatch not refused (cycle %0d)", cycle);
      if (!cont_valid_o || cont_o.ptr != alloc_i.ptr)
        $fatal(
            1,
            "continuity redirect %b ptr %h, expected ptr %h (cycle %0d)",
            cont_valid_o,
            cont_o.ptr,
            alloc_i.ptr,
            cycle
        );
      seen_cont++;
    end else if (cont_valid_o) begin
      $fatal(1, "continuity redirect without a mismatch (cycle %0d)", cycle);
    end
    take = alloc_valid_i && alloc_ready_o && !mismatch;
    if (take && tail_known && used() + alloc_i.count > UopqDepth)
      $fatal(1, "allocation of %0d with %0d used (cycle %0d)", alloc_i.count, used(), cycle);
    if (take && tail_known && alloc_slot_o != to_ptr(tail))
      $fatal(1, "alloc_slot %h, expected %h (cycle %0d)", alloc_slot_o, to_ptr(tail), cycle);
    if (alloc_valid_i && !mismatch && !alloc_ready_o && UopqDepth - used() >= MaxBlockUops) begin
      refused_cycles++;
      if (refused_cycles > ReadyGrace)
        $fatal(1, "block refused with %0d entries free (cycle %0d)", UopqDepth - used(), cycle);
    end else begin
      refused_cycles = 0;
    end
    seen_full += alloc_valid_i && !alloc_ready_o && !mismatch;

    @(posedge clk_i);

    // delivery
    if (deliver_ready_i && n > 0) begin
      if (data[(head+n-1)%UopqDepth].uclass == UcFault) begin
        stopped = 1;
        seen_fault_stop++;
      end
      for (int i = 0; i < n; i++) filled[(head+i)%UopqDepth] = 0;
      head += n;
      delivered += n;
    end

    // decoder writes
    for (int i = 0; i < DecodeWriteWidth; i++) begin
      if (wr_valid_i[i]) begin
        filled[wr_i[i].slot.idx] = 1;
        data[wr_i[i].slot.idx]   = wr_i[i].uop;
      end
    end

    // allocation
    if (take) begin
      block_t b;
      if (!tail_known) begin
        tail = alloc_slot_o;
        head = tail;
        tail_known = 1;
      end
      b.ptr = alloc_i.ptr;
      b.first = tail;
      b.count = alloc_i.count;
      b.first_pc = alloc_i.first_pc;
      b.fault_last = 0;
      for (int i = 0; i < alloc_i.count; i++) filled[(tail+i)%UopqDepth] = 0;
      tail += alloc_i.count;
      blocks.push_back(b);
      rec_valid = 1;
      rec_fell  = alloc_i.fell_through;
      rec_exit  = alloc_i.exit_pc;
    end

    // squash
    if (squash_i.valid && $test$plusargs("trace")) begin
      $display("%0t squash all %b keep %h head %0d tail %0d lanes %0d", $time, squash_i.all,
               squash_i.keep_ptr, head, tail, n);
      foreach (blocks[i])
      $display("  block %h first %0d count %0d", blocks[i].ptr, blocks[i].first, blocks[i].count);
    end
    if (squash_i.valid) begin
      if (squash_i.all) begin
        tail_known = 0;
        blocks.delete();
        rec_valid = 0;
        stopped   = 0;
      end else begin
        kept = -1;
        foreach (blocks[i]) if (!ftq_younger(blocks[i].ptr, squash_i.keep_ptr)) kept = i;
        if (kept < int'(blocks.size()) - 1) rec_valid = 0;
        while (int'(blocks.size()) > kept + 1) void'(blocks.pop_back());
        if (kept >= 0) tail = blocks[kept].first + blocks[kept].count;
      end
    end

    // fully delivered blocks other than the newest are of no further use
    while (blocks.size() > 1 && blocks[0].first + blocks[0].count <= head)
      void'(blocks.pop_front());
    @(negedge clk_i);
  endtask

  // Fill up to DecodeWriteWidth unfilled entries of allocated blocks, in random order
  task automatic random_writes(int unsigned pct);
    int unsigned open_slots[$];
    int lane = 0;
    if (!tail_known) return;
    for (int unsigned s = head; s < tail; s++) if (!filled[s%UopqDepth]) open_slots.push_back(s);
    open_slots.shuffle();
    foreach (open_slots[i]) begin
      if (lane == DecodeWriteWidth) break;
      if (($urandom() % 100) < pct) begin
        wr_valid_i[lane] = 1'b1;
        wr_i[lane].slot  = to_ptr(open_slots[i]);
        wr_i[lane].uop   = slot_uop(open_slots[i]);
        lane++;
      end
    end
  endtask

  // Allocate one block and remember its chain for the next one
  task automatic alloc_block(int count, bit fell = 1, bit fault_last = 0);
    alloc_valid_i = 1'b1;
    alloc_i = make_block(count, fell);
    do tick(); while (!alloc_ready_o_taken());
    if (fault_last && count > 0) blocks[$].fault_last = 1;
  endtask

  // True when the last tick allocated the block that was presented
  function automatic bit alloc_ready_o_taken();
    if (blocks.size() > 0 && blocks[$].ptr == alloc_i.ptr) begin
      next_ptr = ftq_inc(alloc_i.ptr);
      next_pc = alloc_i.exit_pc;
      next_fell = alloc_i.fell_through;
      alloc_valid_i = 1'b0;
      return 1;
    end
    return 0;
  endfunction

  task automatic fill_all();
    while (tail_known) begin
      bit any = 0;
      for (int unsigned s = head; s < tail; s++) if (!filled[s%UopqDepth]) any = 1;
      if (!any) break;
      random_writes(100);
      tick();
      wr_valid_i = '0;
    end
  endtask

  task automatic drain();
    deliver_ready_i = 1'b1;
    while (expected_lanes() > 0) tick();
    deliver_ready_i = 1'b0;
  endtask

  task automatic squash(bit all, ftq_ptr_t keep);
    squash_i.valid = 1'b1;
    squash_i.all = all;
    squash_i.keep_ptr = keep;
    tick();
    squash_i = '0;
    next_ptr = ftq_inc(keep);
    if (all) next_fell = 0;
  endtask

  // Directed cases
  task automatic case_first_cycle();
    do_reset();
    @(negedge clk_i);
    next_ptr  = '0;
    next_fell = 0;
    alloc_block(3);
    fill_all();
    drain();
  endtask

  // Blocks fill out of order and delivery stops at the first unfilled entry
  task automatic case_out_of_order();
    for (int b = 0; b < 4; b++) alloc_block(5 + b);
    // fill the second block first, then the third, then the first
    for (int k = 1; k >= 0; k--) begin
      int unsigned base = blocks[k].first;
      for (int i = 0; i < blocks[k].count; i++) begin
        wr_valid_i[i] = 1'b1;
        wr_i[i].slot  = to_ptr(base + i);
        wr_i[i].uop   = slot_uop(base + i);
      end
      deliver_ready_i = 1'b1;
      tick();
      wr_valid_i = '0;
    end
    repeat (2) tick();
    fill_all();
    drain();
  endtask

  // 15 compressed instructions and an AMO make 17 micro-ops in one block
  task automatic case_seventeen();
    alloc_block(MaxBlockUops);
    alloc_block(2);
    fill_all();
    deliver_ready_i = 1'b1;
    repeat (4) tick();
    deliver_ready_i = 1'b0;
    if (used() != 0) $fatal(1, "17 micro-op block not delivered, %0d left", used());
  endtask

  // Allocate with no delivery until the queue refuses, then drain
  task automatic case_full();
    int unsigned start = seen_full;
    while (seen_full == start) begin
      alloc_valid_i = 1'b1;
      alloc_i = make_block(1 + $urandom() % MaxBlockUops, 1);
      tick();
      void'(alloc_ready_o_taken());
    end
    alloc_valid_i = 1'b0;
    fill_all();
    for (int i = 0; i < 3; i++) tick();
    drain();
  endtask

  // A mismatch is refused and reported, recovery keeps the previous block
  task automatic case_continuity();
    ftq_ptr_t prev;
    alloc_block(4, 1);
    prev = blocks[$].ptr;
    alloc_valid_i = 1'b1;
    alloc_i = make_block(3, 1, 1);
    tick();
    if (alloc_ready_o_taken()) $fatal(1, "mismatching block allocated");
    alloc_valid_i = 1'b0;
    squash(0, prev);
    // the same pointer comes back with the right start
    alloc_block(3, 0);
    // no check after a block that did not fall through
    alloc_valid_i = 1'b1;
    alloc_i = make_block(2, 1, 1);
    do tick(); while (!alloc_ready_o_taken());
    // zero micro-op block takes part in the check
    alloc_block(0, 1);
    alloc_valid_i = 1'b1;
    alloc_i = make_block(2, 1, 1);
    tick();
    if (alloc_ready_o_taken()) $fatal(1, "mismatch after an empty block allocated");
    alloc_valid_i = 1'b0;
    squash(0, blocks[$].ptr);
    alloc_block(2, 1);
    fill_all();
    drain();
  endtask

  // A fault micro-op stops delivery until a squash with all
  task automatic case_fault();
    ftq_ptr_t last;
    alloc_block(3, 0, 1);
    alloc_block(4);
    fill_all();
    deliver_ready_i = 1'b1;
    repeat (4) tick();
    if (used() != 4) $fatal(1, "delivery after a fault, %0d left", used());
    last = blocks[$].ptr;
    squash(0, last);
    repeat (2) tick();
    if (used() != 4) $fatal(1, "delivery after a squash without all");
    squash(1, last);
    alloc_block(2);
    fill_all();
    drain();
  endtask

  // Squash without all drops younger blocks and moves the tail back, with all empties the queue
  task automatic case_squash();
    for (int b = 0; b < 5; b++) alloc_block(3 + b);
    fill_all();
    squash(0, blocks[2].ptr);
    if (used() != 3 + 4 + 5) $fatal(1, "squash kept %0d entries", used());
    alloc_block(6);
    squash(0, blocks[$].ptr);
    fill_all();
    deliver_ready_i = 1'b1;
    tick();
    squash(1, blocks[$].ptr);
    deliver_ready_i = 1'b0;
    // the newest block was kept by pointer but emptied, so the next block is not checked
    alloc_valid_i = 1'b1;
    alloc_i = make_block(2, 1, 1);
    do tick(); while (!alloc_ready_o_taken());
    fill_all();
    drain();
  endtask

  // Random traffic
  task automatic random_traffic();
    int unsigned reset_at = RandomCycles / 2 + $urandom() % 500;
    int unsigned alloc_pct = 60, write_pct = 50, ready_pct = 70;
    for (int unsigned n = 0; n < RandomCycles; n++) begin
      int r;
      if (n == reset_at) begin
        do_reset(1 + $urandom() % 4);
        // blocks are allocated in FTQ order, which starts again at entry 0
        next_ptr  = '0;
        next_fell = 0;
      end
      if (n % 400 == 0) begin
        alloc_pct = 20 + $urandom() % 80;
        write_pct = 10 + $urandom() % 90;
        ready_pct = 10 + $urandom() % 90;
      end
      idle();
      deliver_ready_i = ($urandom() % 100) < ready_pct;
      r = $urandom() % 1000;
      if (r < 15 || (stopped && r < 100)) begin
        squash_i.valid = 1'b1;
        squash_i.all = 1'b1;
        squash_i.keep_ptr = blocks.size() > 0 ? blocks[$].ptr : ftq_dec(next_ptr);
        next_ptr = ftq_inc(squash_i.keep_ptr);
        next_fell = 0;
        tick();
        continue;
      end
      if (r < 30 && blocks.size() > 0) begin
        // keep a block at or after the one holding the head, so no delivered entry is dropped
        int first_ok = blocks.size() - 1;
        int lanes = deliver_ready_i ? expected_lanes() : 0;
        for (int i = blocks.size() - 1; i >= 0; i--)
        if (blocks[i].first + blocks[i].count > head + lanes || i == blocks.size() - 1)
          first_ok = i;
        else break;
        r = first_ok + $urandom() % (blocks.size() - first_ok);
        squash_i.valid = 1'b1;
        squash_i.keep_ptr = blocks[r].ptr;
        next_ptr = ftq_inc(blocks[r].ptr);
        next_fell = 0;
        tick();
        continue;
      end
      random_writes(write_pct);
      if (($urandom() % 100) < alloc_pct) begin
        int count = $urandom() % 100 < 5 ? 0 : 1 + $urandom() % MaxBlockUops;
        bit fell = $urandom() % 2;
        bit broken = ($urandom() % 100) < 3;
        alloc_valid_i = 1'b1;
        alloc_i = make_block(count, fell, broken);
        tick();
        if (alloc_ready_o_taken()) begin
          if (($urandom() % 100) < 2 && count > 0) blocks[$].fault_last = 1;
        end else if (cont_valid_o) begin
          // recovery keeps the block before the refused one
          ftq_ptr_t refused = alloc_i.ptr;
          idle();
          squash_i.valid = 1'b1;
          squash_i.keep_ptr = ftq_dec(refused);
          tick();
          next_ptr = refused;
        end
      end else begin
        tick();
      end
    end
    idle();
  endtask

  initial begin
    int unsigned seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    idle();
    $display("%0t case_first_cycle", $time);
    case_first_cycle();
    $display("%0t case_out_of_order", $time);
    case_out_of_order();
    $display("%0t case_seventeen", $time);
    case_seventeen();
    $display("%0t case_full", $time);
    case_full();
    $display("%0t case_continuity", $time);
    case_continuity();
    $display("%0t case_fault", $time);
    case_fault();
    $display("%0t case_squash", $time);
    case_squash();
    $display("%0t random_traffic", $time);
    random_traffic();
    $display("delivered %0d, continuity refusals %0d, refused for room %0d, fault stops %0d",
             delivered, seen_cont, seen_full, seen_fault_stop);
    $display("TEST PASSED");
    $finish;
  end

endmodule
