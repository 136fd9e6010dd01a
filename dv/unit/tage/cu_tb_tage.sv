// Unit testbench of the bimodal base and the speculative global history
module cu_tb_tage;
  import cu_pkg::*;

  localparam int unsigned Seed = 32'd29;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned WrongPathBits = 96;
  localparam int unsigned StartPool = 24;
  localparam int FoldLength[TageTables] = '{8, 16, 32, 64, 128, 256};

  typedef logic [NumSlots-1:0][CtrWidth-1:0] bim_word_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic p1_valid_i;
  logic [VaddrWidth-1:0] p1_pc_i;
  logic p1_fire_i;
  logic p2_fire_i;
  logic flush_i;
  logic spec_valid_i;
  hist_upd_t spec_i;
  logic repair_valid_i;
  hist_ckpt_t repair_ckpt_i;
  hist_upd_t repair_upd_i;
  logic restart_valid_i;
  hist_ckpt_t restart_ckpt_i;
  hist_upd_t restart_upd_i;
  hist_ckpt_t ckpt_o;
  logic [NumSlots-1:0] p3_taken_o;
  logic [NumSlots-1:0][CtrWidth-1:0] p3_ctr_o;
  train_t chk_i;
  logic chk_change_o;
  logic wr_valid_i;
  train_t wr_i;

  cu_tage dut (.*);

  int unsigned cycle = 0;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Bench rules
  NoReadInWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(p1_fire_i && wr_valid_i))
  else $fatal(1, "bench fired P1 in a training write cycle");
  FireNeedsValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p1_fire_i |-> p1_valid_i)
  else $fatal(1, "bench fired P1 without a block");

  // History held without an update
  CkptHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(spec_valid_i || repair_valid_i || restart_valid_i) |=> $stable(
      ckpt_o
  ))
  else $fatal(1, "history changed without an update");

  // ---------------------------------------------------------------------------
  // History model
  // ---------------------------------------------------------------------------
  typedef struct {
    int len;
    hist_ckpt_t ckpt;
  } hist_state_t;

  // bits of the current path since reset, oldest first, and every state along it
  bit hist_bits[$];
  hist_state_t states[$];
  int high_water;
  int unsigned spec_count = 0, repair_count = 0, restart_count = 0, wraps = 0;

  function automatic bit newest_bit(int len, int i);
    return (len - 1 - i) >= 0 ? hist_bits[len-1-i] : 1'b0;
  endfunction

  // Folds straight from the definition: bit i of the newest L lands at i mod W
  function automatic hist_ckpt_t expect_ckpt(int len, logic [PathHistWidth-1:0] path);
    hist_ckpt_t c = '0;
    c.ptr  = GhistPtrWidth'(len);
    c.path = path;
    for (int i = 0; i < GhistRecentWidth; i++) c.recent[i] = newest_bit(len, i);
    for (int t = 0; t < TageTables; t++)
    for (int i = 0; i < FoldLength[t]; i++)
    if (newest_bit(len, i)) begin
      c.folds[t].idx[i%TageIdxWidth]      = ~c.folds[t].idx[i%TageIdxWidth];
      c.folds[t].tag0[i%TageTagWidth]     = ~c.folds[t].tag0[i%TageTagWidth];
      c.folds[t].tag1[i%(TageTagWidth-1)] = ~c.folds[t].tag1[i%(TageTagWidth-1)];
    end
    return c;
  endfunction

  function automatic void hist_reset();
    hist_state_t s;
    hist_bits.delete();
    states.delete();
    s.len  = 0;
    s.ckpt = '0;
    states.push_back(s);
    high_water = 0;
  endfunction

  // Go back to states[base] and add the block's bits
  function automatic void hist_apply(int base, hist_upd_t upd);
    hist_state_t s = states[base];
    logic [PathHistWidth-1:0] path = s.ckpt.path;
    while (states.size() > base + 1) void'(states.pop_back());
    while (hist_bits.size() > s.len) void'(hist_bits.pop_back());
    for (int i = 0; i < int'(upd.count); i++) hist_bits.push_back(upd.bits[i]);
    if (upd.path_valid) path = {path[PathHistWidth-2:0], 1'b0} ^ upd.path_pc[16:1];
    if ((s.len % GhistBufLen) + int'(upd.count) >= GhistBufLen) wraps++;
    s.len += int'(upd.count);
    s.ckpt = expect_ckpt(s.len, path);
    states.push_back(s);
    if (s.len > high_water) high_water = s.len;
  endfunction

  // A state a restart may name: on the current path and within the wrong-path bound
  function automatic int pick_base(int depth);
    int last = states.size() - 1;
    int base = last - int'($urandom() % (depth + 1));
    if (base < 0) base = 0;
    while (base < last && states[base].len + WrongPathBits < high_water) base++;
    return base;
  endfunction

  function automatic hist_upd_t rand_upd();
    hist_upd_t u;
    u.count = 2'($urandom() % 3);
    u.bits = 2'($urandom());
    u.path_valid = ($urandom() % 3) != 0;
    u.path_pc = {$urandom(), $urandom()};
    return u;
  endfunction

  // ---------------------------------------------------------------------------
  // Bimodal model
  // ---------------------------------------------------------------------------
  // the RAM is not reset, so what was written stays known across a reset
  bim_word_t bim_word[BimEntries];
  bit bim_known[BimEntries];
  logic [VaddrWidth-1:0] start_pool[StartPool];

  bit p2_valid, p2_known, p3_valid, p3_known;
  bim_word_t p2_word, p3_word;
  logic [BimIdxWidth-1:0] p2_idx, p3_idx;
  int unsigned p3_checked = 0, writes = 0, change_seen = 0, change_clear = 0;

  function automatic logic [BimIdxWidth-1:0] bim_idx(logic [VaddrWidth-1:0] start);
    return start[BimIdxWidth:1];
  endfunction

  // Training rules per slot, in table order
  function automatic bim_word_t bim_train(ftq_entry_t e);
    bim_word_t w = e.meta.bim_ctr;
    for (int i = 0; i < NumSlots; i++) begin
      bit dir;
      if (!e.slots[i].valid || e.slots[i].br_type != BrCond) continue;
      if (e.resolve.valid && e.resolve.offset == e.slots[i].offset) begin
        if (e.resolve.br_type != BrCond) continue;
        dir = e.resolve.taken;
      end else if (e.resolve.valid && e.resolve.offset < e.slots[i].offset) begin
        continue;
      end else if (e.taken && i > int'(e.taken_slot)) begin
        continue;
      end else if (e.resolve.false_slot[i]) begin
        continue;
      end else begin
        dir = e.taken && int'(e.taken_slot) == i;
      end
      if (dir && w[i] != 2'd3) w[i] = w[i] + 1'b1;
      if (!dir && w[i] != 2'd0) w[i] = w[i] - 1'b1;
    end
    return w;
  endfunction

  function automatic logic [VaddrWidth-1:0] rand_start();
    logic [VaddrWidth-1:0] s = start_pool[$urandom()%StartPool];
    // upper bits do not take part in the index
    if (($urandom() % 4) == 0) s[VaddrWidth-1:12] = 36'({$urandom(), $urandom()});
    return s;
  endfunction

  function automatic br_type_e rand_type();
    case ($urandom() % 8)
      0: return BrJump;
      1: return BrCall;
      2: return BrRet;
      3: return BrInd;
      default: return BrCond;
    endcase
  endfunction

  // A committed entry as the FTQ would hand it over
  function automatic train_t rand_train();
    train_t r;
    ftq_entry_t e;
    int len, last_offset;
    r = '0;
    r.ptr = ftq_ptr_t'($urandom());
    e = '0;
    e.start = rand_start();
    e.start[0] = 1'b0;
    len = 2 + $urandom() % (BlockParcels - 1);
    e.len = BlockLenWidth'(len);
    e.slots[0].offset = BlockOffsetWidth'($urandom() % (len - 1));
    e.slots[1].offset = BlockOffsetWidth'(int'(e.slots[0].offset) + 1 +
                                          $urandom() % (len - 1 - e.slots[0].offset));
    for (int i = 0; i < NumSlots; i++) begin
      e.slots[i].valid = ($urandom() % 6) != 0;
      e.slots[i].br_type = rand_type();
      e.slots[i].rvc = $urandom() % 2;
    end
    if (e.slots[0].valid || e.slots[1].valid) begin
      e.taken = $urandom() % 2;
      e.taken_slot = e.slots[1].valid && (!e.slots[0].valid || ($urandom() % 2));
    end
    e.target = {$urandom(), $urandom()};
    last_offset = e.taken ? int'(e.slots[e.taken_slot].offset) : len - 1;
    for (int i = 0; i < NumSlots; i++) begin
      // saturated counters often, so entries that change nothing come up
      case ($urandom() % 4)
        0: e.meta.bim_ctr[i] = 2'd0;
        1: e.meta.bim_ctr[i] = 2'd3;
        default: e.meta.bim_ctr[i] = 2'($urandom());
      endcase
      e.meta.cond_pred[i] = e.taken && int'(e.taken_slot) == i;
    end
    if (($urandom() % 5) < 2) begin
      e.resolve.valid  = 1'b1;
      e.resolve.offset = BlockOffsetWidth'($urandom() % (last_offset + 1));
      if (($urandom() % 2) == 0) e.resolve.offset = e.slots[$urandom()%NumSlots].offset;
      e.resolve.taken = $urandom() % 2;
      e.resolve.target = {$urandom(), $urandom()};
      e.resolve.br_type = ($urandom() % 4) == 0 ? BrNone : rand_type();
      e.resolve.rvc = $urandom() % 2;
      for (int i = 0; i < NumSlots; i++)
      if (e.resolve.offset == e.slots[i].offset) begin
        // a slot of another type cannot resolve as a conditional branch
        if (e.slots[i].br_type != BrCond && e.resolve.br_type == BrCond) e.resolve.br_type = BrNone;
      end else begin
        e.resolve.false_slot[i] = ($urandom() % 4) == 0;
      end
    end
    r.entry = e;
    return r;
  endfunction

  function automatic bit train_changes(train_t r);
    return bim_train(r.entry) != r.entry.meta.bim_ctr;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle driver
  // ---------------------------------------------------------------------------
  typedef struct {
    bit p1_valid;
    logic [VaddrWidth-1:0] p1_pc;
    bit p1_fire;
    bit p2_fire;
    bit flush;
    bit spec;
    hist_upd_t spec_upd;
    bit repair;
    int repair_base;
    hist_upd_t repair_upd;
    bit restart;
    int restart_base;
    hist_upd_t restart_upd;
    train_t chk;
    bit wr;
    train_t wr_rec;
  } stim_t;

  function automatic stim_t quiet();
    stim_t s;
    s.p1_valid = 0;
    s.p1_pc = '0;
    s.p1_fire = 0;
    s.p2_fire = 0;
    s.flush = 0;
    s.spec = 0;
    s.spec_upd = '0;
    s.repair = 0;
    s.repair_base = 0;
    s.repair_upd = '0;
    s.restart = 0;
    s.restart_base = 0;
    s.restart_upd = '0;
    s.chk = '0;
    s.wr = 0;
    s.wr_rec = '0;
    return s;
  endfunction

  task automatic idle();
    p1_valid_i = 1'b0;
    p1_pc_i = '0;
    p1_fire_i = 1'b0;
    p2_fire_i = 1'b0;
    flush_i = 1'b0;
    spec_valid_i = 1'b0;
    spec_i = '0;
    repair_valid_i = 1'b0;
    repair_ckpt_i = '0;
    repair_upd_i = '0;
    restart_valid_i = 1'b0;
    restart_ckpt_i = '0;
    restart_upd_i = '0;
    chk_i = '0;
    wr_valid_i = 1'b0;
    wr_i = '0;
  endtask

  // Drive at the falling edge, check 1 ns later, update the model at the rising edge
  task automatic step(stim_t s);
    bim_word_t expect_word;
    p1_valid_i = s.p1_valid;
    p1_pc_i = s.p1_pc;
    p1_fire_i = s.p1_fire;
    p2_fire_i = s.p2_fire;
    flush_i = s.flush;
    spec_valid_i = s.spec;
    spec_i = s.spec_upd;
    repair_valid_i = s.repair;
    repair_ckpt_i = s.repair ? states[s.repair_base].ckpt : '0;
    repair_upd_i = s.repair_upd;
    restart_valid_i = s.restart;
    restart_ckpt_i = s.restart ? states[s.restart_base].ckpt : '0;
    restart_upd_i = s.restart_upd;
    chk_i = s.chk;
    wr_valid_i = s.wr;
    wr_i = s.wr_rec;
    #1;

    if (ckpt_o !== states[$].ckpt)
      $fatal(
          1,
          "ckpt: got ptr %0d recent %h path %h folds %h, want ptr %0d recent %h path %h folds %h (%0d bits, cycle %0d)",
          ckpt_o.ptr,
          ckpt_o.recent,
          ckpt_o.path,
          ckpt_o.folds,
          states[$].ckpt.ptr,
          states[$].ckpt.recent,
          states[$].ckpt.path,
          states[$].ckpt.folds,
          states[$].len,
          cycle
      );

    if (chk_change_o !== train_changes(s.chk))
      $fatal(
          1,
          "chk_change_o %b for entry start %h slots %p taken %b/%0d ctr %h resolve %p (cycle %0d)",
          chk_change_o,
          s.chk.entry.start,
          s.chk.entry.slots,
          s.chk.entry.taken,
          s.chk.entry.taken_slot,
          s.chk.entry.meta.bim_ctr,
          s.chk.entry.resolve,
          cycle
      );
    if (train_changes(s.chk)) change_seen++;
    else change_clear++;

    if (p3_valid && p3_known) begin
      for (int i = 0; i < NumSlots; i++)
      if (p3_ctr_o[i] !== p3_word[i] || p3_taken_o[i] !== p3_word[i][1])
        $fatal(
            1,
            "P3 counters %h taken %b, want %h for index %h (cycle %0d)",
            p3_ctr_o,
            p3_taken_o,
            p3_word,
            p3_idx,
            cycle
        );
      p3_checked++;
    end

    @(posedge clk_i);
    if (rst_ni) begin
      if (s.restart) begin
        hist_apply(s.restart_base, s.restart_upd);
        restart_count++;
      end else if (s.repair) begin
        hist_apply(s.repair_base, s.repair_upd);
        repair_count++;
      end else if (s.spec) begin
        hist_apply(states.size() - 1, s.spec_upd);
        spec_count++;
      end

      if (s.p2_fire) begin
        p3_valid = 1;
        p3_known = p2_known;
        p3_word  = p2_word;
        p3_idx   = p2_idx;
      end
      if (s.flush) p2_valid = 0;
      else if (s.p1_fire) begin
        p2_valid = 1;
        p2_idx   = bim_idx(s.p1_pc);
        p2_known = bim_known[p2_idx];
        p2_word  = bim_word[p2_idx];
      end else if (s.p2_fire) p2_valid = 0;
      if (s.wr) begin
        bim_word[bim_idx(s.wr_rec.entry.start)]  = bim_train(s.wr_rec.entry);
        bim_known[bim_idx(s.wr_rec.entry.start)] = 1;
        writes++;
      end
    end
    @(negedge clk_i);
  endtask

  task automatic do_reset(int unsigned cycles = 3);
    idle();
    #1 rst_ni = 1'b0;
    hist_reset();
    p2_valid = 0;
    p3_valid = 0;
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // A training write for an entry that changes a counter
  function automatic train_t rand_write();
    train_t r;
    do r = rand_train(); while (!train_changes(r));
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // A speculative update comes with a block firing from P1
  function automatic stim_t spec_stim(hist_upd_t upd);
    stim_t s = quiet();
    s.spec = 1;
    s.spec_upd = upd;
    s.p1_valid = 1;
    s.p1_pc = rand_start();
    s.p1_fire = 1;
    s.p2_fire = p2_valid;
    return s;
  endfunction

  // Updates in the first cycle after reset, then the wrap of the buffer
  task automatic case_first_cycle_and_wrap();
    stim_t s;
    step(spec_stim('{count: 2'd2, bits: 2'b11, path_valid: 1'b1, path_pc: 48'h8000_1234}));
    step(spec_stim('{count: 2'd1, bits: 2'b01, path_valid: 1'b0, path_pc: '0}));
    // fill to ptr 510, then two bits that cross the end of the buffer
    while (states[$].len % GhistBufLen != GhistBufLen - 2) begin
      s = spec_stim(rand_upd());
      if (states[$].len % GhistBufLen == GhistBufLen - 3 && s.spec_upd.count == 2)
        s.spec_upd.count = 1;
      step(s);
    end
    step(spec_stim('{count: 2'd2, bits: 2'b10, path_valid: 1'b0, path_pc: '0}));
    // and once more a full lap, so every fold has a leaving bit
    repeat (400) step(spec_stim(rand_upd()));
    s = quiet();
    repeat (2) step(s);
  endtask

  // Restart over repair over speculative update when they meet
  task automatic case_priority();
    stim_t s;
    for (int i = 0; i < 60; i++) begin
      s = spec_stim(rand_upd());
      s.repair = (i % 3) != 2;
      s.repair_base = pick_base(3);
      s.repair_upd = rand_upd();
      s.restart = (i % 3) != 1;
      s.restart_base = pick_base(30);
      s.restart_upd = rand_upd();
      step(s);
      step(spec_stim(rand_upd()));
    end
  endtask

  // Write then read, a write while P2 holds an older read of the same word, aliasing starts
  task automatic case_bimodal();
    stim_t s;
    for (int n = 0; n < StartPool * 4; n++) begin
      logic [VaddrWidth-1:0] start;
      start = start_pool[n%StartPool];
      s = quiet();
      s.wr = 1;
      s.wr_rec = rand_write();
      s.wr_rec.entry.start = start;
      step(s);
      // read it back through P1, P2 and P3, with the start's upper bits changed
      s = quiet();
      s.p1_valid = 1;
      s.p1_pc = start ^ (48'(n) << 20);
      s.p1_fire = 1;
      step(s);
      s = quiet();
      s.p2_fire = 1;
      step(s);
      s = quiet();
      step(s);
      if (!p3_valid || !p3_known || p3_idx != bim_idx(start))
        $fatal(1, "bench: P3 does not hold the word just written");
      // read, stall P2 over a write to the same word, then move on
      s = quiet();
      s.p1_valid = 1;
      s.p1_pc = start;
      s.p1_fire = 1;
      step(s);
      s = quiet();
      s.wr = 1;
      s.wr_rec = rand_write();
      s.wr_rec.entry.start = start;
      step(s);
      s = quiet();
      s.wr = n % 2;
      s.wr_rec = rand_write();
      s.wr_rec.entry.start = start ^ 48'h10_0000;
      step(s);
      s = quiet();
      s.p2_fire = 1;
      step(s);
      s = quiet();
      step(s);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  task automatic random_phase(int unsigned cycles);
    stim_t s;
    for (int unsigned n = 0; n < cycles; n++) begin
      s = quiet();
      s.chk = rand_train();
      s.flush = ($urandom() % 30) == 0;
      s.wr = !s.flush && ($urandom() % 5) == 0;
      if (s.wr) s.wr_rec = rand_write();
      s.p2_fire = p2_valid && !s.flush && ($urandom() % 10) < 7;
      s.p1_valid = ($urandom() % 10) < 8;
      s.p1_pc = rand_start();
      s.p1_fire = s.p1_valid && !s.flush && !s.wr && (!p2_valid || s.p2_fire) &&
          ($urandom() % 10) < 8;
      s.spec = s.p1_fire && ($urandom() % 10) != 0;
      s.spec_upd = rand_upd();
      s.repair = ($urandom() % 12) == 0;
      s.repair_base = pick_base(3);
      s.repair_upd = rand_upd();
      // mostly short wrong paths, so the history still grows and wraps
      s.restart = ($urandom() % 20) == 0;
      s.restart_base = pick_base(($urandom() % 8) == 0 ? WrongPathBits : 4);
      s.restart_upd = rand_upd();
      step(s);
    end
  endtask

  initial begin
    void'($urandom(Seed));
    for (int i = 0; i < StartPool; i++) begin
      start_pool[i] = {$urandom(), $urandom()};
      start_pool[i][0] = 1'b0;
    end
    foreach (bim_known[i]) bim_known[i] = 0;
    idle();
    hist_reset();
    @(negedge clk_i);
    do_reset();
    case_first_cycle_and_wrap();
    case_priority();
    case_bimodal();
    random_phase(RandomCycles / 2);
    // reset in the middle of traffic, then an update in the first cycle after it
    do_reset(2);
    random_phase(RandomCycles / 2);
    $display("updates %0d speculative, %0d repairs, %0d restarts, %0d buffer wraps, %0d bits",
             spec_count, repair_count, restart_count, wraps, states[$].len);
    $display(
        "bimodal %0d writes, %0d P3 words checked, chk_change_o %0d checked, %0d set and %0d clear",
        writes, p3_checked, change_seen + change_clear, change_seen, change_clear);
    $display("TEST PASSED");
    $finish;
  end

endmodule
