// Back end: takes micro-ops, checks them against the commit log and the
// reference decoder, redirects off the wrong path and commits blocks
class cu_backend;

  typedef struct {
    bit valid;
    longint unsigned pc;
    ftq_ptr_t ftq;
    logic [BlockOffsetWidth-1:0] offset;
    bit rvc;
    int size;
    br_type_e br_type;
    bit pred_taken;
  } insn_t;

  typedef struct {
    ftq_ptr_t ptr;
    bit finished;
    longint commit_at;
  } block_t;

  virtual cu_tb_if vif;
  cu_tb_cfg cfg;
  cu_rng rng;
  cu_ref_model model;
  cu_commit_log log;
  cu_l2_model l2;
  cu_ptw_model ptw;
  cu_trace_checker trace;
  cu_csr_agent csr;
  cu_coverage cov;
  cu_addr_spaces spaces;
  // set by the environment
  cu_pmp_agent pmp;

  // position in the commit log
  int pos;
  bit done;
  longint done_cycle;

  insn_t last;
  bit check_next;
  bit in_crack;
  uop_t crack_expect;
  uop_t crack_first;

  // redirect in preparation and the one just taken
  bit discarding;
  bit redirect_pending;
  bit redirect_wait_csr;
  redirect_t pending;
  longint redirect_at;
  bit redirect_now;
  bit expect_first;
  longint unsigned first_target;
  longint redirect_cycle;
  bit redirect_hit;
  bit fault_seen;
  bit paging_started;
  bit leaf_switched;

  // ordering of correct-path micro-ops
  bit have_prev;
  uop_t prev;
  bit prev_redirected;

  block_t blocks[$];

  // lanes of this cycle that were on the correct path
  bit [DeliverWidth-1:0] lane_correct;
  bit take_correct;

  // cycles left of the current stall burst
  int stall_left;

  longint now;
  longint last_delivery;
  int errors;
  longint uops_total;
  longint idle_total;
  int insns;
  int discarded;
  int wrong_path_checked;
  int redirects;
  int mispredicts;
  int injected;
  int replays;
  int faults;
  int second_faults_expected;
  int commits;
  longint unsigned last_fault_pc;
  bit pmp_wait;
  int fault_repeats;

  // measurements
  longint warm_cycle;
  int warm_pos;
  int latencies[$];
  // micro-ops delivered in the decode window, and those with from_uc set
  longint window_uops;
  longint window_uops_from_uc;
  // first micro-op of a redirect to a resident line, by path
  int slow_hit_latencies[$];
  int fast_hits;

  function new(virtual cu_tb_if vif, cu_tb_cfg cfg, cu_ref_model model, cu_commit_log log,
               cu_l2_model l2, cu_ptw_model ptw, cu_trace_checker trace, cu_csr_agent csr,
               cu_coverage cov);
    this.vif = vif;
    this.cfg = cfg;
    this.model = model;
    this.log = log;
    this.l2 = l2;
    this.ptw = ptw;
    this.trace = trace;
    this.csr = csr;
    this.cov = cov;
    rng = new(cfg.seed * 7 + 3);
    leaf_switched = 0;
    reset();
  endfunction

  function void reset();
    pos = 0;
    done = 0;
    last = '{valid: 0, pc: 0, ftq: '0, offset: '0, rvc: 0, size: 0, br_type: BrNone, pred_taken: 0};
    check_next = 0;
    in_crack = 0;
    discarding = 0;
    redirect_pending = 0;
    redirect_now = 0;
    expect_first = 0;
    fault_seen = 0;
    paging_started = 0;
    have_prev = 0;
    prev_redirected = 0;
    blocks.delete();
    stall_left = 0;
    uops_total = 0;
    idle_total = 0;
    warm_cycle = -1;
    window_uops = 0;
    window_uops_from_uc = 0;
    last_delivery = now;
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR backend: cycle %0d log position %0d: %s", now, pos, msg);
  endfunction

  static function string uop_text(uop_t u);
    return $sformatf(
        "pc %h ftq %0d.%0d offset %0d insn %h class %s",
        u.pc,
        u.ftq.wrap,
        u.ftq.idx,
        u.offset,
        u.insn,
        u.uclass.name()
    );
  endfunction

  static function string reg_text(reg_ref_t r);
    return $sformatf("%s%0d%s", r.fp ? "f" : "x", r.idx, r.valid ? "" : "(invalid)");
  endfunction

  // every field that does not depend on the prediction
  static function string diff(uop_t got, uop_t exp);
    string t;
    t = "";
    if (got.pc != exp.pc) t = {t, $sformatf(" pc %h/%h", got.pc, exp.pc)};
    if (got.rvc != exp.rvc) t = {t, $sformatf(" rvc %0d/%0d", got.rvc, exp.rvc)};
    if (got.insn != exp.insn) t = {t, $sformatf(" insn %h/%h", got.insn, exp.insn)};
    if (got.uclass != exp.uclass)
      t = {t, $sformatf(" uclass %s/%s", got.uclass.name(), exp.uclass.name())};
    if (got.fn != exp.fn) t = {t, $sformatf(" fn %s/%s", got.fn.name(), exp.fn.name())};
    if (got.funct3 != exp.funct3) t = {t, $sformatf(" funct3 %0d/%0d", got.funct3, exp.funct3)};
    if (got.funct7 != exp.funct7) t = {t, $sformatf(" funct7 %h/%h", got.funct7, exp.funct7)};
    if (got.word != exp.word) t = {t, $sformatf(" word %0d/%0d", got.word, exp.word)};
    if (got.rd != exp.rd) t = {t, " rd ", reg_text(got.rd), "/", reg_text(exp.rd)};
    if (got.rs1 != exp.rs1) t = {t, " rs1 ", reg_text(got.rs1), "/", reg_text(exp.rs1)};
    if (got.rs2 != exp.rs2) t = {t, " rs2 ", reg_text(got.rs2), "/", reg_text(exp.rs2)};
    if (got.rs3 != exp.rs3) t = {t, " rs3 ", reg_text(got.rs3), "/", reg_text(exp.rs3)};
    if (got.imm != exp.imm) t = {t, $sformatf(" imm %h/%h", got.imm, exp.imm)};
    if (got.crack_idx != exp.crack_idx)
      t = {t, $sformatf(" crack_idx %0d/%0d", got.crack_idx, exp.crack_idx)};
    if (got.crack_last != exp.crack_last)
      t = {t, $sformatf(" crack_last %0d/%0d", got.crack_last, exp.crack_last)};
    if (got.fault != exp.fault)
      t = {t, $sformatf(" fault %s/%s", got.fault.name(), exp.fault.name())};
    if (got.fault_second != exp.fault_second)
      t = {t, $sformatf(" fault_second %0d/%0d", got.fault_second, exp.fault_second)};
    return t;
  endfunction

  function void schedule(ftq_ptr_t ptr, logic [BlockOffsetWidth-1:0] offset, redirect_cause_e cause,
                         br_type_e br_type, bit rvc, bit taken, longint unsigned target);
    pending = '0;
    pending.ptr = ptr;
    pending.offset = offset;
    pending.cause = cause;
    pending.br_type = br_type;
    pending.rvc = rvc;
    pending.taken = taken;
    pending.target = cu_ref_model::sext_pc(target);
    redirect_pending = 1;
    redirect_wait_csr = 0;
    redirect_at = now + rng.range(0, cfg.redirect_delay_max);
    discarding = 1;
    check_next = 0;
  endfunction

  function void schedule_from_last(redirect_cause_e cause, bit taken, longint unsigned target);
    schedule(last.ftq, last.offset, cause, cause == CauseMispredict ? last.br_type : BrNone,
             last.rvc, taken, target);
  endfunction

  // fence.i, sfence.vma or a satp write at an ordinary instruction
  function void inject(longint unsigned next_pc);
    int pick;
    injected++;
    if (pmp.active() && pmp.setup_done && rng.chance(40)) begin
      pmp.random_write(log.at(0));
      schedule_from_last(CauseCsrWrite, 0, next_pc);
      redirect_wait_csr = 1;
      return;
    end
    pick = rng.range(0, 11);
    if (pick < 4) begin
      schedule_from_last(CauseFenceI, 0, next_pc);
    end else if (pick >= 10) begin
      // an interrupt after the instruction, its handler left out: the trap and
      // its return both land on the next instruction
      schedule_from_last(pick == 10 ? CauseException : CauseTrapReturn, 0, next_pc);
    end else if (pick < 8) begin
      schedule_from_last(CauseSfenceVma, 0, next_pc);
      pending.sfence_vaddr_valid = rng.chance(50);
      pending.sfence_vaddr = VaddrWidth'(log.at(rng.range(0, log.size() - 1)));
      pending.sfence_asid_valid = rng.chance(50);
      pending.sfence_asid = rng.chance(50) ? csr.satp.asid : AsidWidth'(rng.range(0, 65535));
    end else begin
      schedule_from_last(CauseCsrWrite, 0, next_pc);
      csr.write(CsrSatp, csr.satp);
      redirect_wait_csr = 1;
    end
  endfunction

  // the first instruction runs in M mode; then satp is written and the
  // privilege dropped with a redirect to the next instruction
  function void start_paging(longint unsigned next_pc);
    satp_t value;
    paging_started = 1;
    // one NAPOT region over all of memory with execute permission, as boot
    // code sets up before it leaves M mode
    csr.write(CsrPmpaddrBase, {Xlen{1'b1}} >> (Xlen - PmpAddrWidth));
    csr.write(CsrPmpcfg0, 64'h1F);
    value = '0;
    value.mode = satp_mode_e'(cfg.paging_mode);
    value.asid = AsidWidth'(cfg.seed);
    csr.write(CsrSatp, value);
    schedule_from_last(CauseCsrWrite, 0, next_pc);
    redirect_wait_csr = 1;
    pending.priv_valid = 1'b1;
    pending.priv = cfg.user_mode != 0 ? PrivU : PrivS;
  endfunction

  // The tables now map the code with leaves of another size. Only the page of
  // the next instruction is fenced, so its walk installs a leaf that overlaps
  // the entries the ITLB still holds for the other pages.
  function void switch_leaves(longint unsigned next_pc);
    leaf_switched = 1;
    ptw.level = cfg.leaf_level_after;
    schedule_from_last(CauseSfenceVma, 0, next_pc);
    pending.sfence_vaddr_valid = 1'b1;
    pending.sfence_vaddr = VaddrWidth'(next_pc);
  endfunction

  // PMP entries written at the first instruction, then the privilege of the test
  function void start_pmp(longint unsigned next_pc);
    pmp.setup(log.at(0));
    schedule_from_last(CauseCsrWrite, 0, next_pc);
    redirect_wait_csr = 1;
    pending.priv_valid = 1'b1;
    pending.priv = cfg.pmp_priv == 0 ? PrivU : (cfg.pmp_priv == 1 ? PrivS : PrivM);
    pmp.priv = pending.priv;
  endfunction

  function void finish_insn(uop_t u);
    longint unsigned next_pc;
    bit taken;
    last.valid = 1;
    last.pc = longint'(u.pc[47:0]);
    last.ftq = u.ftq;
    last.offset = u.offset;
    last.rvc = u.rvc;
    last.size = u.rvc ? 2 : 4;
    last.br_type = cu_ref_model::br_type_of(u);
    last.pred_taken = u.pred_taken;
    pos++;
    insns++;
    if (cfg.perf_warm > 0 && pos == cfg.perf_warm) begin
      warm_cycle = now;
      warm_pos   = pos;
    end
    if (pos >= log.size()) begin
      done = 1;
      done_cycle = now;
      return;
    end
    next_pc = log.at(pos);
    taken   = next_pc != last.pc + longint'(last.size);
    if (last.br_type != BrNone) begin
      if (u.pred_taken != taken) begin
        mispredicts++;
        schedule_from_last(CauseMispredict, taken, next_pc);
      end else if (cfg.replay_permille > 0 && rng.range(0, 999) < cfg.replay_permille) begin
        // a back end that replays younger work redirects with the outcome that was predicted
        replays++;
        schedule_from_last(CauseMispredict, taken, next_pc);
      end else begin
        check_next = 1;
      end
    end else if (taken) begin
      fail($sformatf("log leaves %h for %h, but it is no control transfer", last.pc, next_pc));
    end else if (u.pred_taken) begin
      mispredicts++;
      schedule_from_last(CauseMispredict, 0, next_pc);
    end else if (cfg.paging_mode != 0 && !paging_started) begin
      start_paging(next_pc);
    end else if (spaces != null && spaces.due(pos)) begin
      satp_t value;
      value = csr.satp;
      value.asid = spaces.enter(pos);
      csr.write(CsrSatp, value);
      schedule_from_last(CauseCsrWrite, 0, next_pc);
      redirect_wait_csr = 1;
    end else if (pmp.active() && !pmp.setup_done) begin
      start_pmp(next_pc);
    end else if (u.uclass == UcFenceI) begin
      schedule_from_last(CauseFenceI, 0, next_pc);
    end else if (cfg.leaf_switch_at > 0 && !leaf_switched && pos >= cfg.leaf_switch_at) begin
      switch_leaves(next_pc);
    end else if (rng.range(0, 999) < cfg.inject_permille) begin
      inject(next_pc);
    end else begin
      check_next = 1;
    end
  endfunction

  function void take_fault(uop_t u);
    uop_t exp;
    uop_t image_uops[2];
    int   size;
    longint unsigned pc, part;
    bit first_bad, second_bad, first_was, second_was;
    faults++;
    cov.sample_fault(u);
    void'(model.decode_at(longint'(u.pc[47:0]), image_uops, size));
    exp = '0;
    exp.pc = u.pc;
    exp.uclass = UcFault;
    exp.crack_last = 1'b1;
    pc = longint'(u.pc[47:0]);

    // which half faults
    first_bad = ptw.is_lazy(pc) || l2.is_error_vaddr(pc) || pmp.denies(pc);
    second_bad = size == 4 &&
        (ptw.is_lazy(pc + 2) || l2.is_error_vaddr(pc + 2) || pmp.denies(pc + 2));
    first_was = ptw.was_lazy(pc) || l2.was_error_vaddr(pc) || pmp.was_denied(pc);
    second_was = size == 4 &&
        (ptw.was_lazy(pc + 2) || l2.was_error_vaddr(pc + 2) || pmp.was_denied(pc + 2));
    // a late repeat after both halves were repaired can name either
    if (first_bad) exp.fault_second = 1'b0;
    else if (second_bad) exp.fault_second = 1'b1;
    else if (first_was != second_was) exp.fault_second = second_was;
    else exp.fault_second = u.fault_second && size == 4;

    // a faulting first parcel is never fetched, so its size is unknown
    exp.rvc = !exp.fault_second;
    $display("fault micro-op %s fault %s fault_second %0d rvc %0d", uop_text(u), u.fault.name(),
             u.fault_second, u.rvc);
    if (exp.fault_second && u.fault_second && pc == cfg.expect_second_fault)
      second_faults_expected++;
    part = exp.fault_second ? pc + 2 : pc;
    // A page still unmapped decides the kind. Otherwise a walk or a fill from
    // before the last repair may still deliver its fault, or an error line may.
    if (ptw.is_lazy(part)) begin
      exp.fault = ptw.lazy[part>>12];
    end else if (ptw.was_lazy(part) && u.fault == ptw.mapped[part>>12]) begin
      exp.fault = u.fault;
    end else if (l2.is_error_vaddr(part) || l2.was_error_vaddr(part)) begin
      exp.fault = FaultAccess;
    end else if (ptw.was_lazy(part)) begin
      exp.fault = ptw.mapped[part>>12];
    end else if (pmp.denies(part) || pmp.was_denied(part)) begin
      exp.fault = FaultAccess;
    end else begin
      fail({"fault micro-op on the correct path where none is due: ", uop_text(u)});
      return;
    end
    ptw.map_page(part);
    l2.clear_error_vaddr(part);
    pmp_wait = 0;
    if (pmp.denies(part)) begin
      pmp.faults_seen++;
      if (pc == cfg.pmp_stop_at) begin
        // a locked entry: the test ends at the fault
        begin
          string text;
          text = diff(u, exp);
          if (text != "") fail({"fault micro-op ", uop_text(u), " got/expected:", text});
        end
        $display("fault at %h from a locked PMP entry ends the program", pc);
        done = 1;
        done_cycle = now;
        return;
      end
      if (!pmp.repair(part)) fail({"a locked PMP entry denies the correct path: ", uop_text(u)});
      pmp_wait = 1;
    end
    if (pc == last_fault_pc) begin
      fault_repeats++;
      if (fault_repeats > 4) fail({"the same fault five times in a row: ", uop_text(u)});
    end else begin
      fault_repeats = 0;
    end
    last_fault_pc = pc;
    begin
      string text;
      text = diff(u, exp);
      if (text != "") fail({"fault micro-op ", uop_text(u), " got/expected:", text});
    end
    schedule(u.ftq, u.offset, CauseException, BrNone, u.rvc, 0, longint'(u.pc[47:0]));
    redirect_wait_csr = pmp_wait;
  endfunction

  // Wrong-path micro-ops still decode the bytes at their pc. With paging the
  // bytes behind a wrong-path address are not the image's, so the check is off.
  function void check_decode_only(uop_t u);
    uop_t exp[2];
    int count, size;
    string text;
    if (cfg.paging_mode != 0 || u.uclass == UcFault) return;
    count = model.decode_at(longint'(u.pc[47:0]), exp, size);
    if (u.crack_idx && count != 2) begin
      fail({"second half of an instruction that is not cracked: ", uop_text(u)});
      return;
    end
    text = diff(u, exp[u.crack_idx]);
    if (text != "") fail({"wrong-path ", uop_text(u), " got/expected:", text});
    wrong_path_checked++;
  endfunction

  // A block that starts inside the previous instruction owns nothing and
  // delivers no micro-op, so the next block may follow it directly.
  function bit skips_empty(ftq_ptr_t ptr);
    ftq_ptr_t skipped;
    longint unsigned start, prev_end;
    prev_end = longint'(prev.pc[47:0]) + (prev.rvc ? 2 : 4);
    skipped  = ftq_inc(prev.ftq);
    for (int i = 0; i < 2; i++) begin
      if (!trace.have[trace.key(skipped)]) return 0;
      start = longint'(trace.records[trace.key(skipped)].start);
      if (start <= longint'(prev.pc[47:0]) || start >= prev_end) return 0;
      skipped = ftq_inc(skipped);
      if (skipped == ptr) return 1;
    end
    return 0;
  endfunction

  function void check_order(uop_t u);
    if (!have_prev) return;
    if (u.ftq == prev.ftq) begin
      if (prev_redirected)
        fail({"micro-op of the redirected block after the redirect: ", uop_text(u)});
      else if (u.offset <= prev.offset && !(u.crack_idx && u.offset == prev.offset))
        fail($sformatf(
             "offset %0d after offset %0d in one block: %s", u.offset, prev.offset, uop_text(u)));
    end else begin
      if (u.ftq != ftq_inc(prev.ftq) && !(!prev_redirected && skips_empty(u.ftq)))
        fail($sformatf(
             "block %0d.%0d follows block %0d.%0d: %s",
             u.ftq.wrap,
             u.ftq.idx,
             prev.ftq.wrap,
             prev.ftq.idx,
             uop_text(
                 u
             )
             ));
      if (!prev_redirected && !prev.block_end)
        fail({"new block after a micro-op without block_end: ", uop_text(u)});
    end
  endfunction

  function void track_block(ftq_ptr_t ptr);
    block_t b;
    if (blocks.size() > 0 && blocks[$].ptr == ptr) return;
    if (blocks.size() > 0 && !blocks[$].finished) begin
      blocks[$].finished  = 1;
      blocks[$].commit_at = now + rng.range(0, cfg.commit_delay_max);
    end
    b.ptr = ptr;
    b.finished = 0;
    b.commit_at = 0;
    blocks.push_back(b);
  endfunction

  // A path must use the block's final range and exit, never the micro-BTB's
  // guess, so every micro-op lies inside the traced length, and a conditional
  // or indirect transfer carries pred_taken only at the traced taken slot.
  function void check_final(uop_t u, pred_trace_t t);
    br_slot_t slot;
    if (int'(u.offset) >= int'(t.len))
      fail($sformatf(
           "offset %0d outside the final length %0d of the block at %h: %s",
           u.offset,
           t.len,
           t.start,
           uop_text(
               u
           )
           ));
    if (!u.pred_taken || !(u.uclass inside {UcBranch, UcJalr})) return;
    slot = t.slots[t.taken_slot];
    if (!t.taken || !slot.valid || slot.offset != u.offset)
      fail($sformatf(
           "pred_taken where the final record of the block at %h is %s: %s",
           t.start,
           t.taken ? $sformatf("taken at offset %0d", slot.offset) : "not taken",
           uop_text(
               u
           )
           ));
  endfunction

  function void take_uop(uop_t u);
    uop_t exp[2];
    int count, size;
    string text;
    longint unsigned pc;

    if (fault_seen) fail({"micro-op delivered after a fault micro-op: ", uop_text(u)});
    if (u.uclass == UcFault) fault_seen = 1;
    if (discarding || done) begin
      discarded++;
      check_decode_only(u);
      return;
    end

    pc = longint'(u.pc[47:0]);
    if (expect_first) begin
      expect_first = 0;
      latencies.push_back(int'(now - redirect_cycle));
      if (redirect_hit && u.from_uc) fast_hits++;
      else if (redirect_hit) slow_hit_latencies.push_back(int'(now - redirect_cycle));
      if (u.pc != cu_ref_model::sext_pc(first_target))
        fail($sformatf("first micro-op after the redirect has pc %h, target %h", u.pc, first_target
             ));
    end

    if (in_crack) begin
      in_crack = 0;
      take_correct = 1;
      text = diff(u, crack_expect);
      if (text != "" || u.ftq != crack_first.ftq || u.offset != crack_first.offset)
        fail({"second half of ", uop_text(crack_first), " got/expected:", text});
      check_order(u);
      prev = u;
      cov.sample_uop(u);
      finish_insn(u);
      return;
    end

    if (pos >= log.size()) return;
    if (pc != log.at(pos) || u.pc != cu_ref_model::sext_pc(pc)) begin
      // Only a transfer predicted taken may be followed by another address.
      // Anything else is a repeat or a gap in the predicted path.
      if (last.valid && check_next && !last.pred_taken) begin
        fail($sformatf(
             "micro-op at %h follows %h, which was not predicted taken: %s",
             u.pc,
             last.pc,
             uop_text(
                 u
             )
             ));
        discarding = 1;
      end else if (last.valid && check_next) begin
        mispredicts++;
        schedule_from_last(CauseMispredict, log.at(pos) != last.pc + longint'(last.size), log.at(pos
                           ));
        discarded++;
      end else begin
        fail($sformatf("micro-op at %h where the log has %h: %s", u.pc, log.at(pos), uop_text(u)));
        discarding = 1;
      end
      return;
    end

    take_correct = 1;
    check_order(u);
    if (trace.have[trace.key(u.ftq)]) begin
      pred_trace_t t;
      t = trace.records[trace.key(u.ftq)];
      if (longint'(u.offset) != ((pc - longint'(t.start)) & 64'hFFFF_FFFF_FFFF) >> 1)
        fail($sformatf("offset %0d in block starting at %h: %s", u.offset, t.start, uop_text(u)));
      check_final(u, t);
    end
    have_prev = 1;
    prev = u;
    prev_redirected = 0;
    track_block(u.ftq);
    cov.sample_uop(u);

    if (u.uclass == UcFault) begin
      take_fault(u);
      return;
    end

    if (pmp.denies(pc) || (!u.rvc && pmp.denies(pc + 2)))
      fail({"micro-op delivered from a line that PMP denies: ", uop_text(u)});
    count = model.decode_at(pc, exp, size);
    text  = diff(u, exp[0]);
    if (text != "") fail({uop_text(u), " got/expected:", text});
    if (count == 2) begin
      if (u.pred_taken || u.block_end) fail({"prediction bits on the first half of ", uop_text(u)});
      in_crack = 1;
      crack_expect = exp[1];
      crack_first = u;
      return;
    end
    finish_insn(u);
  endfunction

  function void drive();
    bit stall;
    if (cfg.stall_burst > 0) begin
      if (stall_left == 0 && rng.chance(cfg.stall_pct)) stall_left = rng.range(1, cfg.stall_burst);
      stall = stall_left > 0;
      if (stall_left > 0) stall_left--;
    end else begin
      stall = cfg.perf_decode == 0 && cfg.perf_redirect == 0 && rng.chance(cfg.stall_pct);
    end
    vif.deliver_ready = !stall && !csr.hold_ready;

    redirect_now = redirect_pending && now >= redirect_at && (!redirect_wait_csr || csr.idle());
    vif.be_redirect_valid = redirect_now;
    vif.be_redirect = redirect_now ? pending : '0;

    vif.commit_valid = 0;
    vif.commit = '0;
    if (rng.chance(60)) begin
      int youngest;
      youngest = -1;
      foreach (blocks[i]) begin
        if (!blocks[i].finished || blocks[i].commit_at > now) break;
        youngest = i;
      end
      if (youngest >= 0) begin
        vif.commit_valid = 1;
        vif.commit.ptr   = blocks[youngest].ptr;
        commits++;
        for (int i = 0; i <= youngest; i++) void'(blocks.pop_front());
      end
    end
  endfunction

  function void sample ();
    cov.sample_deliver($countones(vif.deliver_valid), vif.deliver_ready);
    if (vif.deliver_ready && vif.deliver_valid == 0) idle_total++;
    lane_correct = '0;
    if (vif.deliver_ready && vif.deliver_valid != 0) begin
      last_delivery = now;
      for (int lane = 0; lane < DeliverWidth; lane++) begin
        if (!vif.deliver_valid[lane]) break;
        uops_total++;
        if (warm_cycle >= 0 && !done) begin
          window_uops++;
          if (vif.deliver_uop[lane].from_uc) window_uops_from_uc++;
        end
        take_correct = 0;
        take_uop(vif.deliver_uop[lane]);
        lane_correct[lane] = take_correct;
      end
    end

    if (redirect_now) begin
      redirect_now = 0;
      redirect_pending = 0;
      discarding = 0;
      fault_seen = 0;
      in_crack = 0;
      redirects++;
      csr.backend_redirects++;
      expect_first   = !done;
      first_target   = longint'(pending.target[47:0]);
      redirect_cycle = now;
      redirect_hit   = l2.resident_vaddr(first_target) && (warm_cycle >= 0 || cfg.perf_warm == 0);
      if (pending.cause == CauseFenceI) l2.fence_i();
      if (blocks.size() == 0 || blocks[$].ptr != pending.ptr)
        fail("redirect names a block the back end does not hold");
      else if (!blocks[$].finished) begin
        blocks[$].finished  = 1;
        blocks[$].commit_at = now + rng.range(0, cfg.commit_delay_max);
      end
      prev.ftq = pending.ptr;
      prev_redirected = 1;
      trace.on_redirect(pending);
      cov.sample_redirect(pending);
    end

    if (done && !redirect_pending && blocks.size() > 0 && !blocks[$].finished) begin
      blocks[$].finished  = 1;
      blocks[$].commit_at = now;
    end

    if (!done && now - last_delivery > cfg.watchdog)
      fail($sformatf("nothing delivered for %0d cycles", cfg.watchdog));
  endfunction

endclass
