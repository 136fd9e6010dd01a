// Unit testbench of the fetch target queue
module cu_tb_ftq;
  import cu_pkg::*;

  localparam int unsigned DefaultSeed = 32'd37;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned WatchdogCycles = 200000;

  typedef logic [VaddrWidth-1:0] addr_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic p2_offer_valid_i;
  logic enq_valid_i;
  ftq_enq_t enq_i;
  logic enq_ready_o;
  ftq_ptr_t enq_ptr_o;
  logic final_valid_i;
  ftq_final_t final_i;
  logic sp_valid_o;
  logic sp_may_valid_o;
  logic sp_ready_i;
  fetch_block_t sp_block_o;
  ftq_ptr_t rd_ptr_i;
  ftq_entry_t rd_entry_o;
  squash_t squash_i;
  logic resolve_valid_i;
  ftq_ptr_t resolve_ptr_i;
  resolve_t resolve_i;
  logic commit_valid_i;
  commit_t commit_i;
  logic train_valid_o;
  train_t train_o;
  logic train_ready_i;
  logic ras_commit_valid_o;
  ras_op_e ras_commit_op_o;
  addr_t ras_commit_addr_o;

  // prefetcher read port, on a random live entry
  logic [FtqIdxWidth-1:0] pf_idx_i = '0;
  logic [PageOffsetWidth-1:0] pf_offset_o;
  logic [BlockLenWidth-1:0] pf_len_o;
  trans_t pf_trans_o;
  logic pf_final_seen_o;
  ftq_ptr_t steer_ptr_o;
  // The micro-op cache never hits here, so every head takes the slow path and
  // only P2 offers go to the fast path.
  logic fast_valid_o;
  logic fast_ready_i;
  logic uc_enable_i;
  offer_cancel_t offer_cancel_o;
  logic steer_valid_o;
  logic steer_fire_o;
  logic p1_valid_i;
  addr_t p1_start_i;
  logic uc_lookup_valid_o;
  addr_t uc_lookup_start_o;
  logic uc_tags_ready_i;
  logic uc_hit_first_i = 1'b0;
  logic uc_hit_full_i = 1'b0;
  logic cont_valid_i;
  cont_redirect_t cont_i;
  logic path_final_valid_o;
  ftq_final_t path_final_o;
  logic steer_load_o;
  steer_cmp_t steer_next_o;

  cu_ftq dut (.*);

  // Model: pointers count blocks since reset, entries are indexed by pointer index
  int unsigned train_n, commit_n, steer_n, tail_n;
  ftq_entry_t entry[FtqDepth];
  bit final_done[FtqDepth];
  // block enqueued whose final record is still to come, -1 when none
  int pending_final = -1;
  int unsigned pending_wait;
  int unsigned quiet_after_squash;
  // keep pointer as an offset from the newest committed entry, -1 for a random one
  int forced_keep = -1;
  // the block at the steer pointer was offered to the slow path and not taken, so
  // it stays there whatever the tags say
  bit stuck;
  // the block refused by the continuity check, which is fetched again on the slow path
  bit forced;
  int unsigned forced_n;
  // final record of a head taken in the cycle it arrived, due on the path stream next
  bit late_due;
  ftq_final_t late_final;
  // the micro-op cache's copy of the offered block, as loaded from steer_next_o
  steer_cmp_t copy;
  // P2 offer of the last cycle that was not enqueued, cancelled in this one
  bit cancel_due;
  int unsigned cancel_n;

  // Knobs
  int unsigned enq_pct = 70, sp_ready_pct = 70, train_ready_pct = 70;
  int unsigned commit_pct = 30, squash_permille = 15, resolve_pct = 10, late_final_pct = 5;
  int unsigned tags_low_pct = 20, p1_valid_pct = 60;
  // fast path ready, P2 blocks that are not enqueued, micro-op cache enabled
  int unsigned fast_ready_pct = 70, p2_kill_pct = 10, uc_enable_pct = 100;

  int unsigned cycle = 0;
  int unsigned seen_full = 0, seen_provisional = 0, seen_bypass = 0, seen_ras = 0;
  int unsigned seen_squash = 0, seen_trained = 0, seen_late = 0, seen_copy_p2 = 0;
  int unsigned seen_tags_wait = 0, seen_tags_stuck = 0, seen_ready_waits = 0, seen_tags_forced = 0;
  int unsigned seen_lookup_queue = 0, seen_lookup_p2 = 0, seen_lookup_p1 = 0;
  int unsigned seen_lookup_offered = 0, seen_lookup_empty = 0, seen_lookup_squash = 0;
  int unsigned seen_pf_waiting = 0, seen_pf_final = 0, seen_pf_bypass = 0;
  int unsigned lookup_errors = 0;
  int unsigned seen_p2_both = 0, seen_p2_slow = 0, seen_p2_forced = 0, seen_p2_cancel = 0;
  int unsigned seen_p2_cancel_squash = 0, seen_p2_reoffer = 0;
  int unsigned seen_p2_fast_busy = 0, seen_p2_slow_busy = 0, seen_p2_full = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  SteerHolds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sp_valid_o && !sp_ready_i && !squash_i.valid) |=>
      (squash_i.valid || (sp_valid_o && sp_block_o.ptr == $past(
      sp_block_o.ptr
  ) && sp_block_o.start == $past(
      sp_block_o.start
  ))))
  else $fatal(1, "steered block not held");
  TrainHolds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (train_valid_o && !train_ready_i) |=> (train_valid_o && $stable(
      train_o
  )))
  else $fatal(1, "training record not held");

  function automatic ftq_ptr_t to_ptr(int unsigned n);
    ftq_ptr_t p;
    p.idx  = FtqIdxWidth'(n % FtqDepth);
    p.wrap = (n / FtqDepth) % 2;
    return p;
  endfunction

  function automatic int unsigned slot(int unsigned n);
    return n % FtqDepth;
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic ftq_enq_t rand_enq();
    ftq_enq_t e;
    for (int i = 0; i < $bits(ftq_enq_t); i += 32) e = (e << 32) | $bits(ftq_enq_t)'($urandom());
    e.start[0] = 1'b0;
    e.len = BlockLenWidth'(1 + $urandom() % BlockParcels);
    // most blocks translate cleanly, so P2 offers reach the fast path
    if ($urandom() % 100 < 80) begin
      e.trans.fault0 = FaultNone;
      e.trans.fault1 = FaultNone;
      e.trans.pmp_deny0 = 1'b0;
      e.trans.pmp_deny1 = 1'b0;
    end
    if (e.taken) e.slots[e.taken_slot].valid = 1'b1;
    return e;
  endfunction

  function automatic ftq_final_t rand_final(int unsigned n);
    ftq_final_t f;
    for (int i = 0; i < $bits(ftq_final_t); i += 32)
    f = (f << 32) | $bits(ftq_final_t)'($urandom());
    f.ptr = to_ptr(n);
    f.len = BlockLenWidth'(1 + $urandom() % BlockParcels);
    // calls and returns in the taken slot are common enough to train the return stack often
    if ($urandom() % 2) begin
      f.taken = 1'b1;
      f.slots[f.taken_slot].valid = 1'b1;
      f.slots[f.taken_slot].br_type = br_type_e'(BrCall + $urandom() % 4);
    end
    // a predicted-taken exit always sits in a valid slot
    if (f.taken) f.slots[f.taken_slot].valid = 1'b1;
    return f;
  endfunction

  function automatic resolve_t rand_resolve();
    resolve_t r;
    for (int i = 0; i < $bits(resolve_t); i += 32) r = (r << 32) | $bits(resolve_t)'($urandom());
    r.valid   = 1'b1;
    r.br_type = br_type_e'($urandom() % 7);
    return r;
  endfunction

  // Return-stack commit expected for a trained entry
  function automatic void ras_expect(ftq_entry_t e, output ras_op_e op, output addr_t addr);
    br_type_e t;
    logic [BlockOffsetWidth-1:0] off;
    logic rvc, taken;
    if (e.resolve.valid) begin
      t = e.resolve.br_type;
      off = e.resolve.offset;
      rvc = e.resolve.rvc;
      taken = e.resolve.taken;
    end else begin
      t = e.slots[e.taken_slot].br_type;
      off = e.slots[e.taken_slot].offset;
      rvc = e.slots[e.taken_slot].rvc;
      taken = e.taken;
    end
    op   = RasNop;
    addr = '0;
    if (taken && (t == BrCall || t == BrIndCall)) begin
      op   = RasPush;
      addr = e.start + addr_t'(2 * off) + (rvc ? 2 : 4);
    end else if (t == BrRet && (e.resolve.valid || taken)) begin
      op = RasPop;
    end
  endfunction

  function automatic void final_into(int unsigned n, ftq_final_t f);
    int unsigned s = slot(n);
    entry[s].len = f.len;
    entry[s].slots = f.slots;
    entry[s].taken = f.taken;
    entry[s].taken_slot = f.taken_slot;
    entry[s].target = f.target;
    entry[s].meta = f.meta;
    entry[s].ras = f.ras;
    final_done[s] = 1;
  endfunction

  // Entry compare, leaving out what is not written yet
  function automatic bit entry_equal(ftq_entry_t got, ftq_entry_t want, bit with_final);
    if (!with_final) begin
      got.meta  = '0;
      want.meta = '0;
      got.ras   = '0;
      want.ras  = '0;
    end
    if (!want.resolve.valid) begin
      got.resolve  = got.resolve & resolve_t'({1'b1, {($bits(resolve_t) - 1) {1'b0}}});
      want.resolve = '0;
    end
    return got === want;
  endfunction

  task automatic idle();
    p2_offer_valid_i = 1'b0;
    enq_valid_i = 1'b0;
    enq_i = '0;
    final_valid_i = 1'b0;
    final_i = '0;
    sp_ready_i = 1'b0;
    fast_ready_i = 1'b0;
    uc_enable_i = 1'b1;
    rd_ptr_i = '0;
    squash_i = '0;
    resolve_valid_i = 1'b0;
    resolve_ptr_i = '0;
    resolve_i = '0;
    commit_valid_i = 1'b0;
    commit_i = '0;
    train_ready_i = 1'b0;
    p1_valid_i = 1'b0;
    p1_start_i = '0;
    uc_tags_ready_i = 1'b1;
    cont_valid_i = 1'b0;
    cont_i = '0;
  endtask

  task automatic do_reset(int unsigned cycles = 3);
    idle();
    @(negedge clk_i);
    #1 rst_ni = 1'b0;
    train_n = 0;
    commit_n = 0;
    steer_n = 0;
    tail_n = 0;
    pending_final = -1;
    quiet_after_squash = 0;
    stuck = 0;
    forced = 0;
    late_due = 0;
    copy = '0;
    cancel_due = 0;
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // The lookup names the block after a block that may go this cycle, and otherwise
  // the block that the steer stage offers next if nothing fires.
  function automatic void check_lookup(bit p2_present, bit sq);
    bit offered = steer_n < tail_n || p2_present;
    bit after = offered && (uc_tags_ready_i || stuck || (forced && forced_n == steer_n));
    bit want_valid;
    addr_t want_start;
    string rule;
    if (after && steer_n == tail_n) begin
      want_valid = p1_valid_i;
      want_start = p1_start_i;
      rule = "P1 after the bypassed block";
      seen_lookup_p1 += p1_valid_i;
    end else if (after && steer_n + 1 == tail_n && p2_offer_valid_i) begin
      want_valid = 1;
      want_start = enq_i.start;
      rule = "P2 after the last queued block";
      seen_lookup_p2++;
    end else if (after && steer_n + 1 == tail_n) begin
      want_valid = p1_valid_i;
      want_start = p1_start_i;
      rule = "P1 after the last queued block";
      seen_lookup_p1 += p1_valid_i;
    end else if (after) begin
      want_valid = 1;
      want_start = entry[slot(steer_n+1)].start;
      rule = "queued block after the offered one";
      seen_lookup_queue++;
    end else if (offered) begin
      want_valid = 1;
      want_start = steer_n < tail_n ? entry[slot(steer_n)].start : enq_i.start;
      rule = "offered block, which waits";
      seen_lookup_offered++;
    end else if (p2_offer_valid_i) begin
      want_valid = 1;
      want_start = enq_i.start;
      rule = "P2 with nothing offered";
    end else begin
      want_valid = p1_valid_i;
      want_start = p1_start_i;
      rule = "P1 with nothing offered";
      seen_lookup_empty++;
    end
    seen_lookup_squash += sq;
    if (uc_lookup_valid_o !== want_valid || (want_valid && uc_lookup_start_o !== want_start)) begin
      lookup_errors++;
      if (lookup_errors <= 10)
        $display(
            "ERROR cycle %0d: lookup %b %h, expected %b %h (%s; steer %0d tail %0d, tags %b stuck %b forced %b squash %b)",
            cycle,
            uc_lookup_valid_o,
            uc_lookup_start_o,
            want_valid,
            want_start,
            rule,
            steer_n,
            tail_n,
            uc_tags_ready_i,
            stuck,
            forced && forced_n == steer_n,
            sq
        );
    end
  endfunction

  // One cycle of random stimulus from the knobs, checked and applied to the model
  task automatic cycle_once();
    bit enq, p2, fin, sp_take, train_take, sq, res, com;
    bit room, p2_present, p2_slow, p2_offer, head_take, want_fast_valid, want_may_valid;
    int unsigned fin_n, keep_n, res_n, com_n, rd_n, pf_n;
    ftq_final_t f;
    fetch_block_t want_sp;
    bit want_sp_valid;
    ras_op_e want_op;
    addr_t want_addr;

    idle();

    // the final record of the last block, now or a few cycles late
    fin = 0;
    if (pending_final >= 0) begin
      if (pending_wait == 0 || ($urandom() % 100) >= late_final_pct) begin
        fin   = 1;
        fin_n = pending_final;
      end else begin
        pending_wait--;
      end
    end else if (($urandom() % 1000) < 20 && tail_n > 0) begin
      // a record that outlived its block (no enqueue follows it in this cycle)
      fin   = 1;
      fin_n = tail_n + 1 + $urandom() % 3;
    end
    if (fin) begin
      final_valid_i = 1'b1;
      final_i = rand_final(fin_n);
    end

    // enqueue only with room, with the previous final in or arriving, and not right after a squash
    enq = enq_ready_o && (pending_final < 0 || fin) && quiet_after_squash == 0 &&
        !(fin && fin_n >= tail_n) && ($urandom() % 100) < enq_pct;
    if (enq_ready_o !== ((tail_n - train_n) < FtqDepth))
      $fatal(1, "enq_ready %b with %0d live (cycle %0d)", enq_ready_o, tail_n - train_n, cycle);
    if (enq_ptr_o !== to_ptr(tail_n))
      $fatal(1, "enq_ptr %h, expected %h (cycle %0d)", enq_ptr_o, to_ptr(tail_n), cycle);
    seen_full += !enq_ready_o;
    if (enq) begin
      enq_valid_i = 1'b1;
      enq_i = rand_enq();
    end
    // P2 may hold a block that a late term keeps out of the queue
    p2 = enq || ($urandom() % 100) < p2_kill_pct;
    p2_offer_valid_i = p2;
    if (p2 && !enq) enq_i = rand_enq();

    sp_ready_i = ($urandom() % 100) < sp_ready_pct;
    fast_ready_i = ($urandom() % 100) < fast_ready_pct;
    uc_enable_i = ($urandom() % 100) < uc_enable_pct;
    train_ready_i = ($urandom() % 100) < train_ready_pct;
    uc_tags_ready_i = ($urandom() % 100) >= tags_low_pct;
    p1_valid_i = ($urandom() % 100) < p1_valid_pct;
    p1_start_i = {$urandom(), $urandom()};

    // squash keeps any entry from the one before the oldest uncommitted to the newest
    sq = ($urandom() % 1000) < squash_permille;
    if (sq) begin
      int unsigned named_n;
      keep_n = (commit_n - 1) + $urandom() % (tail_n - commit_n + 1);
      if (forced_keep >= 0) keep_n = commit_n - 1 + forced_keep;
      // the continuity check names the block after the kept one
      named_n = keep_n >= commit_n ? keep_n : keep_n + 1;
      if (commit_n == 0 && keep_n == 32'hFFFF_FFFF) sq = 0;
      if (named_n < train_n || named_n >= tail_n) sq = 0;
      if (sq) begin
        squash_i.valid = 1'b1;
        squash_i.all = $urandom() % 2;
        squash_i.keep_ptr = to_ptr(keep_n);
        rd_n = named_n;
        // a continuity refusal names a steered block, which is dropped and fetched again
        if (named_n == keep_n + 1 && named_n < steer_n && $urandom() % 2) begin
          cont_valid_i = 1'b1;
          cont_i.ptr   = to_ptr(named_n);
        end
      end
    end

    // resolve into a live uncommitted entry, not younger than a squash of this cycle
    res = ($urandom() % 100) < resolve_pct && tail_n > commit_n;
    if (res) begin
      res_n = commit_n + $urandom() % (tail_n - commit_n);
      if (sq && res_n > keep_n) res = 0;
      if (fin && res_n == fin_n) res = 0;
    end
    if (res) begin
      resolve_valid_i = 1'b1;
      resolve_ptr_i = to_ptr(res_n);
      resolve_i = rand_resolve();
    end

    // commit up to a steered entry with its final record, or repeat the last one
    com = ($urandom() % 100) < commit_pct && commit_n > 0 || ($urandom() % 100) < commit_pct;
    if (com) begin
      int unsigned limit = commit_n;
      while (limit < steer_n && final_done[slot(limit)] && !(fin && fin_n == limit)) limit++;
      if (sq && limit > keep_n + 1) limit = keep_n + 1;
      if (limit < commit_n) limit = commit_n;
      if (limit == 0) com = 0;
      else begin
        com_n = (commit_n > 0 ? commit_n - 1 : 0);
        com_n = com_n + $urandom() % (limit - com_n);
        if (res && com_n >= res_n) com = 0;
      end
    end
    if (com) begin
      commit_valid_i = 1'b1;
      commit_i.ptr   = to_ptr(com_n);
    end

    // read port on a live entry without a write this cycle, the named entry in a squash cycle
    if (!sq) begin
      rd_n = train_n;
      if (tail_n > train_n) rd_n = train_n + $urandom() % (tail_n - train_n);
    end
    rd_ptr_i = to_ptr(rd_n);

    pf_n = train_n;
    if (tail_n > train_n) pf_n = train_n + $urandom() % (tail_n - train_n);
    pf_idx_i = FtqIdxWidth'(slot(pf_n));

    #1;
    if ($test$plusargs("trace"))
      $display(
          "%0t fin %b %0d enq %b tail %0d train %0d commit %0d steer %0d sq %b",
          $time,
          fin,
          fin_n,
          enq,
          tail_n,
          train_n,
          commit_n,
          steer_n,
          sq
      );

    // Steer stage. A queued block carries the final record only from the cycle
    // after the record arrived.
    want_sp_valid = 0;
    want_sp = '0;
    if (steer_n < tail_n) begin
      int unsigned s = slot(steer_n);
      ftq_entry_t e = entry[s];
      bit done = final_done[s];
      want_sp_valid = 1;
      if (fin && fin_n == steer_n) seen_bypass++;
      want_sp.ptr = to_ptr(steer_n);
      want_sp.provisional = !done;
      want_sp.start = e.start;
      want_sp.len = e.len;
      want_sp.slots = e.slots;
      want_sp.taken = e.taken;
      want_sp.taken_slot = e.taken_slot;
      want_sp.target = e.target;
      want_sp.trans = e.trans;
    end else if (p2) begin
      want_sp.ptr = to_ptr(tail_n);
      want_sp.provisional = 1'b1;
      want_sp.p2_offer = 1'b1;
      want_sp.start = enq_i.start;
      want_sp.len = enq_i.len;
      want_sp.slots = enq_i.slots;
      want_sp.taken = enq_i.taken;
      want_sp.taken_slot = enq_i.taken_slot;
      want_sp.target = enq_i.target;
      want_sp.trans = enq_i.trans;
    end

    // P2 offer, with nothing queued: to both paths when both are ready, or to the
    // slow path alone when the micro-op cache is off, the block is a refetch or
    // it faults. Tags, squash and the enqueue itself do not matter.
    room = (tail_n - train_n) < FtqDepth;
    p2_present = steer_n == tail_n && p2 && room;
    p2_slow = !uc_enable_i || (forced && forced_n == tail_n) || enq_i.trans.fault0 != FaultNone ||
        enq_i.trans.fault1 != FaultNone || enq_i.trans.pmp_deny0 || enq_i.trans.pmp_deny1;
    p2_offer = p2_present && sp_ready_i && (p2_slow || fast_ready_i);
    if (p2_offer) begin
      want_sp_valid = 1;
      seen_provisional++;
      if (p2_slow) seen_p2_slow++;
      else seen_p2_both++;
      if (p2_slow && uc_enable_i && forced && forced_n == tail_n) seen_p2_forced++;
      if (!enq) seen_p2_cancel++;
      if (sq) seen_p2_cancel_squash++;
      if (cancel_due && cancel_n == tail_n) seen_p2_reoffer++;
    end
    if (p2_present && !p2_slow && sp_ready_i && !fast_ready_i) seen_p2_fast_busy++;
    if (p2_present && !sp_ready_i) seen_p2_slow_busy++;
    if (steer_n == tail_n && p2 && !room) seen_p2_full++;
    want_fast_valid = p2_offer && !p2_slow;
    want_may_valid  = steer_n < tail_n ? 1'b0 : p2_present;

    // a head that is neither stuck on the slow path nor fetched again waits for its tags
    if (steer_n < tail_n && want_sp_valid && !uc_tags_ready_i) begin
      if (forced && forced_n == steer_n) seen_tags_forced++;
      else if (stuck) seen_tags_stuck++;
      else begin
        want_sp_valid = 0;
        seen_tags_wait++;
      end
    end
    // no head is offered in a squash cycle
    if (steer_n < tail_n && sq) want_sp_valid = 0;
    if (steer_n < tail_n) want_may_valid = want_sp_valid;
    if (want_sp_valid && !sp_ready_i) seen_ready_waits++;
    check_lookup(p2_present, sq);
    if (sp_valid_o !== want_sp_valid)
      $fatal(
          1,
          "sp_valid %b, expected %b (steer %0d tail %0d, cycle %0d)",
          sp_valid_o,
          want_sp_valid,
          steer_n,
          tail_n,
          cycle
      );
    // with no hit, every head goes to the slow path alone
    if (sp_may_valid_o !== want_may_valid)
      $fatal(1, "sp_may_valid %b, expected %b (cycle %0d)", sp_may_valid_o, want_may_valid, cycle);
    if (fast_valid_o !== want_fast_valid)
      $fatal(1, "fast_valid %b, expected %b (cycle %0d)", fast_valid_o, want_fast_valid, cycle);
    if (want_sp_valid && sp_block_o !== want_sp)
      $fatal(1, "steered block\n  got  %p\n  want %p\n(cycle %0d)", sp_block_o, want_sp, cycle);
    sp_take   = want_sp_valid && sp_ready_i;
    head_take = sp_take && steer_n < tail_n;

    // a P2 offer that was not enqueued is cancelled from a register in the next cycle
    if (offer_cancel_o.valid !== cancel_due || (cancel_due && offer_cancel_o.ptr !== to_ptr(
            cancel_n
        )))
      $fatal(
          1,
          "offer cancel %b %h, expected %b %h (cycle %0d)",
          offer_cancel_o.valid,
          offer_cancel_o.ptr,
          cancel_due,
          to_ptr(
              cancel_n
          ),
          cycle
      );
    cancel_due = p2_offer && (!enq || sq);
    cancel_n   = tail_n;

    // the micro-op cache's copy names the queued block, or P2 when nothing is queued
    if (copy.queued !== (steer_n < tail_n))
      $fatal(
          1,
          "copy queued %b with steer %0d tail %0d (cycle %0d)",
          copy.queued,
          steer_n,
          tail_n,
          cycle
      );
    if (steer_n < tail_n) begin
      ftq_entry_t e = entry[slot(steer_n)];
      if (copy.offset !== e.start[PageOffsetWidth-1:1] || copy.len !== e.len ||
          copy.ppn0 !== e.trans.ppn0 || copy.crosses !== e.trans.crosses ||
          copy.ppn1 !== e.trans.ppn1 || copy.fault !== (e.trans.fault0 != FaultNone ||
          e.trans.fault1 != FaultNone || e.trans.pmp_deny0 || e.trans.pmp_deny1))
        $fatal(1, "copy %p of entry %0d\n  want %p (cycle %0d)", copy, steer_n, e, cycle);
    end else if (enq) begin
      seen_copy_p2++;
    end

    // Final records for the paths: a record that arrives for the queued head is
    // held back, and follows a cycle later if the head was taken in that cycle.
    begin
      bit want_valid = late_due || (fin && !(steer_n < tail_n && fin_n == steer_n));
      ftq_final_t want_final = late_due ? late_final : final_i;
      if (path_final_valid_o !== want_valid || (want_valid && path_final_o !== want_final))
        $fatal(
            1,
            "path final %b %p, expected %b %p (cycle %0d)",
            path_final_valid_o,
            path_final_o,
            want_valid,
            want_final,
            cycle
        );
      seen_late += late_due;
    end
    late_due   = fin && steer_n < tail_n && fin_n == steer_n && head_take;
    late_final = final_i;
    if (steer_load_o) copy = steer_next_o;

    // redirect read port
    if (tail_n > train_n && !(fin && fin_n == rd_n) && !(res && res_n == rd_n) && !entry_equal(
            rd_entry_o, entry[slot(rd_n)], final_done[slot(rd_n)]
        ))
      $fatal(
          1,
          "entry %0d read\n  got  %p\n  want %p\n(cycle %0d)",
          rd_n,
          rd_entry_o,
          entry[slot(
              rd_n
          )],
          cycle
      );

    // prefetcher read port, which counts a final record of this cycle as seen
    if (tail_n > train_n) begin
      ftq_entry_t e = entry[slot(pf_n)];
      bit done = final_done[slot(pf_n)];
      if (fin && fin_n == pf_n) begin
        e.len = final_i.len;
        done  = 1;
        seen_pf_bypass++;
      end else if (done) begin
        seen_pf_final++;
      end else begin
        seen_pf_waiting++;
      end
      if (pf_final_seen_o !== done || pf_len_o !== e.len ||
          pf_offset_o !== e.start[PageOffsetWidth-1:0] || pf_trans_o !== e.trans)
        $fatal(
            1,
            "prefetch read of entry %0d: final %b len %0d offset %h trans %p, expected %b %0d %h %p (cycle %0d)",
            pf_n,
            pf_final_seen_o,
            pf_len_o,
            pf_offset_o,
            pf_trans_o,
            done,
            e.len,
            e.start[PageOffsetWidth-1:0],
            e.trans,
            cycle
        );
    end

    // training walk and the return-stack commit port
    if (train_valid_o !== (train_n < commit_n))
      $fatal(
          1,
          "train_valid %b with train %0d commit %0d (cycle %0d)",
          train_valid_o,
          train_n,
          commit_n,
          cycle
      );
    train_take = train_n < commit_n && train_ready_i;
    if (train_n < commit_n) begin
      if (train_o.ptr !== to_ptr(train_n) || !entry_equal(train_o.entry, entry[slot(train_n)], 1))
        $fatal(
            1,
            "training record %0d\n  got  %p\n  want %p\n(cycle %0d)",
            train_n,
            train_o,
            entry[slot(
                train_n
            )],
            cycle
        );
      ras_expect(entry[slot(train_n)], want_op, want_addr);
    end
    if (ras_commit_valid_o !== (train_take && want_op != RasNop))
      $fatal(
          1,
          {
            "ras_commit_valid %b, expected op %s for entry %0d: resolve %b %s taken %b,",
            " predicted taken %b slot %0d %s valid %b (cycle %0d)"
          },
          ras_commit_valid_o,
          want_op.name(),
          train_n,
          entry[slot(
              train_n
          )].resolve.valid,
          entry[slot(
              train_n
          )].resolve.br_type.name(),
          entry[slot(
              train_n
          )].resolve.taken,
          entry[slot(
              train_n
          )].taken,
          entry[slot(
              train_n
          )].taken_slot,
          entry[slot(
              train_n
          )].slots[entry[slot(
              train_n
          )].taken_slot].br_type.name(),
          entry[slot(
              train_n
          )].slots[entry[slot(
              train_n
          )].taken_slot].valid,
          cycle
      );
    if (ras_commit_valid_o && (ras_commit_op_o != want_op ||
                               (want_op == RasPush && ras_commit_addr_o != want_addr)))
      $fatal(
          1,
          "ras commit %s %h, expected %s %h (cycle %0d)",
          ras_commit_op_o.name(),
          ras_commit_addr_o,
          want_op.name(),
          want_addr,
          cycle
      );
    seen_ras += ras_commit_valid_o;

    @(posedge clk_i);

    // apply the cycle in the order the specification gives it
    if (fin) begin
      if (fin_n >= train_n && fin_n < tail_n) final_into(fin_n, final_i);
      pending_final = -1;
    end
    if (enq) begin
      int unsigned s = slot(tail_n);
      entry[s] = '0;
      entry[s].start = enq_i.start;
      entry[s].len = enq_i.len;
      entry[s].slots = enq_i.slots;
      entry[s].taken = enq_i.taken;
      entry[s].taken_slot = enq_i.taken_slot;
      entry[s].target = enq_i.target;
      entry[s].trans = enq_i.trans;
      entry[s].hist = enq_i.hist;
      final_done[s] = 0;
      pending_final = tail_n;
      pending_wait = 3;
      tail_n++;
    end
    if (res) entry[slot(res_n)].resolve = resolve_i;
    // the steer pointer passes a P2 offer only when the block was enqueued
    if (head_take || (p2_offer && enq)) begin
      if (forced && forced_n == steer_n) forced = 0;
      steer_n++;
    end
    stuck = want_sp_valid && !sp_take && !sq;
    if (com && com_n + 1 > commit_n) commit_n = com_n + 1;
    if (train_take) begin
      train_n++;
      seen_trained++;
    end
    if (quiet_after_squash > 0) quiet_after_squash--;
    if (cont_valid_i) begin
      forced   = 1;
      forced_n = rd_n;
    end
    if (sq) begin
      seen_squash++;
      tail_n = keep_n + 1;
      if (steer_n > tail_n) steer_n = tail_n;
      if (pending_final >= int'(tail_n)) begin
        // the final record of a dropped block may still come, once, in the next cycle
        pending_final = -1;
      end
      quiet_after_squash = 1;
    end
    @(negedge clk_i);
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) cycle_once();
  endtask

  task automatic set_knobs(int unsigned enq, int unsigned sp, int unsigned tr, int unsigned com,
                           int unsigned sq);
    enq_pct = enq;
    sp_ready_pct = sp;
    train_ready_pct = tr;
    commit_pct = com;
    squash_permille = sq;
  endtask

  // Squash at every position of a queue holding n entries
  task automatic case_squash_positions(int unsigned n);
    for (int k = 0; k <= int'(n); k++) begin
      set_knobs(100, 50, 100, 0, 0);
      while (tail_n - commit_n < n) cycle_once();
      set_knobs(0, 50, 100, 0, 0);
      run(2);
      squash_permille = 1000;
      forced_keep = k;
      cycle_once();
      forced_keep = -1;
      squash_permille = 0;
      // commit and drain so the next round starts on a later index and wraps
      set_knobs(0, 100, 100, 100, 0);
      run(60);
    end
  endtask

  initial begin
    int unsigned seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    idle();
    do_reset();

    // enqueue in the first cycle after reset, provisional dispatch from enq_i
    set_knobs(100, 100, 100, 30, 0);
    run(20);

    // enqueue to full with the steer stage stalled, then drain
    set_knobs(100, 0, 100, 0, 0);
    run(80);
    if (seen_full == 0) $fatal(1, "queue never filled");
    set_knobs(0, 100, 50, 100, 0);
    run(200);
    if (train_n != tail_n) $fatal(1, "queue did not drain: train %0d tail %0d", train_n, tail_n);

    // squash at every position, including across the wrap
    case_squash_positions(FtqDepth - 2);

    // commits that trail and repeat, training with back-pressure
    set_knobs(80, 60, 30, 50, 0);
    run(2000);

    // random traffic, with a reset in the middle
    for (int unsigned phase = 0; phase < RandomCycles / 500; phase++) begin
      set_knobs(10 + $urandom() % 91, 10 + $urandom() % 91, 10 + $urandom() % 91,
                5 + $urandom() % 60, $urandom() % 40);
      resolve_pct = $urandom() % 30;
      late_final_pct = $urandom() % 30;
      tags_low_pct = $urandom() % 50;
      fast_ready_pct = $urandom() % 101;
      p2_kill_pct = $urandom() % 30;
      uc_enable_pct = ($urandom() % 4 == 0) ? 0 : 100;
      if (phase == RandomCycles / 1000) do_reset(1 + $urandom() % 3);
      run(500);
    end

    $display("full %0d, provisional %0d, bypass %0d, squashes %0d, trained %0d, ras commits %0d",
             seen_full, seen_provisional, seen_bypass, seen_squash, seen_trained, seen_ras);
    $display("final records after their head left %0d, copies of a P2 block %0d", seen_late,
             seen_copy_p2);
    if (seen_late == 0 || seen_copy_p2 == 0) $fatal(1, "head record cases not reached");
    $display(
        "tags waits %0d, stuck and refetched blocks past low tags %0d %0d, ready blocks that wait %0d",
        seen_tags_wait, seen_tags_stuck, seen_tags_forced, seen_ready_waits);
    $display(
        "lookups: next queued %0d, P2 %0d, P1 %0d, waiting block %0d, empty stage %0d, squash %0d",
        seen_lookup_queue, seen_lookup_p2, seen_lookup_p1, seen_lookup_offered, seen_lookup_empty,
        seen_lookup_squash);
    if (seen_tags_wait == 0 || seen_tags_stuck == 0 || seen_tags_forced == 0 || seen_ready_waits == 0)
      $fatal(1, "tags-wait cases not reached");
    if (seen_lookup_queue == 0 || seen_lookup_p2 == 0 || seen_lookup_p1 == 0 ||
        seen_lookup_offered == 0 || seen_lookup_empty == 0 || seen_lookup_squash == 0)
      $fatal(1, "lookup cases not reached");
    if (lookup_errors != 0) $fatal(1, "%0d lookup mismatches", lookup_errors);
    $display(
        "P2 offers: both %0d, slow alone %0d (refetch %0d), cancelled %0d (in a squash %0d), offered again %0d",
        seen_p2_both, seen_p2_slow, seen_p2_forced, seen_p2_cancel, seen_p2_cancel_squash,
        seen_p2_reoffer);
    $display("P2 blocks held: fast path busy %0d, slow path busy %0d, queue full %0d",
             seen_p2_fast_busy, seen_p2_slow_busy, seen_p2_full);
    if (seen_p2_both == 0 || seen_p2_slow == 0 || seen_p2_forced == 0 || seen_p2_cancel == 0 ||
        seen_p2_cancel_squash == 0 || seen_p2_reoffer == 0 || seen_p2_fast_busy == 0 ||
        seen_p2_slow_busy == 0 || seen_p2_full == 0)
      $fatal(1, "P2 offer cases not reached");
    $display("prefetch reads: waiting for the final record %0d, final %0d, final this cycle %0d",
             seen_pf_waiting, seen_pf_final, seen_pf_bypass);
    if (seen_pf_waiting == 0 || seen_pf_final == 0 || seen_pf_bypass == 0)
      $fatal(1, "prefetch read cases not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
