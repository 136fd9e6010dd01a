// Unit testbench of the TAGE direction predictor and the speculative global history
module cu_tb_tage;
  import cu_pkg::*;

  localparam int unsigned DefaultSeed = 32'd29;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned WrongPathBits = 96;
  localparam int unsigned StartPool = 24;
  localparam int FoldLength[TageTables] = '{8, 16, 32, 64, 128, 256};
  localparam int Tag1FoldWidth = 9;
  localparam int TagPool = 6;
  localparam int AgePeriod = 8192;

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
  tage_meta_t p3_meta_o;
  train_t chk_i;
  logic chk_load_i;
  logic chk_push_i;
  logic chk_change_o;
  pred_meta_t chk_meta_o;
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
    for (int b = 0; b < 2; b++) c.leaving[t][b] = newest_bit(len, FoldLength[t] - 1 - b);
    for (int t = 0; t < TageTables; t++)
    for (int i = 0; i < FoldLength[t]; i++)
    if (newest_bit(len, i)) begin
      c.folds[t].idx[i%TageIdxWidth]      = ~c.folds[t].idx[i%TageIdxWidth];
      c.folds[t].tag0[i%TageTagWidth]     = ~c.folds[t].tag0[i%TageTagWidth];
      c.folds[t].tag1[i%Tag1FoldWidth]    = ~c.folds[t].tag1[i%Tag1FoldWidth];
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
  // Predictor model
  // ---------------------------------------------------------------------------
  // The RAMs are not reset, so what was written stays known across a reset.
  // Valid bits and useful counters are reset.
  typedef struct {
    bit valid;
    int useful;
    bit known;
    logic [TageTagWidth-1:0] tag;
    logic [NumSlots-1:0][TageCtrWidth-1:0] ctr;
  } tagged_t;

  // what a P1 read returns, as P2 holds it
  typedef struct {
    logic [VaddrWidth-1:0] start;
    hist_ckpt_t hist;
    bit bim_known;
    bim_word_t bim;
    tagged_t read[TageTables];
    logic [TageTagWidth-1:0] tag[TageTables];
  } lookup_t;

  // the P3 outputs, with the parts that depend on an unwritten base word marked
  typedef struct {
    logic [VaddrWidth-1:0] start;
    hist_ckpt_t hist;
    bit bim_known;
    bim_word_t bim;
    logic [NumSlots-1:0] taken;
    logic [NumSlots-1:0] taken_known;
    logic [NumSlots-1:0] alt_known;
    tage_meta_t meta;
  } pred_t;

  // the effect of training one committed block
  typedef struct {
    bim_word_t bim;
    bit bim_change;
    logic [NumSlots-1:0][TageCtrWidth-1:0] ctr;
    bit ctr_change;
    int useful;
    bit useful_change;
    bit alloc_attempt;
    int alloc_table;
    logic [NumSlots-1:0][TageCtrWidth-1:0] alloc_ctr;
    int use_alt;
    bit change;
  } plan_t;

  // what a record taken into the update buffer leaves behind
  typedef struct {
    bit bim_valid;
    logic [BimIdxWidth-1:0] bim_idx;
    bim_word_t bim;
    int provider;
    bit dropped;
    int idx;
    logic [TageTagWidth-1:0] tag;
    logic [NumSlots-1:0][TageCtrWidth-1:0] ctr;
    int useful;
    bit alloc;
    int alloc_table;
    int alloc_idx;
    logic [TageTagWidth-1:0] alloc_tag;
    logic [NumSlots-1:0][TageCtrWidth-1:0] alloc_ctr;
  } recent_t;

  // a record as the update buffer holds it, and whether its provider entry
  // was taken by another tag since the block read it
  typedef struct {
    train_t rec;
    bit stale;
    bit alloc_merge;
  } checked_t;

  localparam int RecentEntries = 8;

  bim_word_t bim_word[BimEntries];
  bit bim_known[BimEntries];
  recent_t recent[$];
  // records taken and not yet written, oldest first
  checked_t waiting[$];
  // The DUT loads the record a step hands over and answers for it in the next
  // step, which also takes it into the ring when asked, as the training
  // stages do.
  bit held_valid = 0;
  bit held_push = 0;
  train_t held_rec = '0;
  int unsigned pushes = 0, forwards = 0, in_flight_cases = 0;
  int unsigned stale_checks = 0, stale_pushes = 0, stale_writes = 0, alloc_merges = 0, stale_cases = 0;
  tagged_t entries[TageTables][TageTableEntries];
  int use_alt;
  int age_count;
  logic [VaddrWidth-1:0] start_pool[StartPool];

  bit p2_valid, p3_valid;
  lookup_t p2_look;
  pred_t p3_pred;
  pred_t predicted[$];
  int unsigned p3_checked = 0, p3_tagged = 0, p3_alt_used = 0;
  int unsigned writes = 0, change_seen = 0, change_clear = 0;
  int unsigned allocs = 0, alloc_fails = 0, provider_writes = 0, useful_writes = 0, agings = 0;
  int unsigned use_alt_moves = 0, steady_blocks = 0, reset_cases = 0;

  function automatic logic [BimIdxWidth-1:0] bim_idx(logic [VaddrWidth-1:0] start);
    return start[BimIdxWidth:1];
  endfunction

  // Index: start bits 10:1 and 20:11, the index fold and the low ten path bits
  // rotated left by the table number
  function automatic int tagged_idx(int t, logic [VaddrWidth-1:0] start, hist_ckpt_t h);
    logic [TageIdxWidth-1:0] rot = h.path[TageIdxWidth-1:0];
    for (int i = 0; i < t; i++) rot = {rot[TageIdxWidth-2:0], rot[TageIdxWidth-1]};
    return int'(start[10:1] ^ start[20:11] ^ h.folds[t].idx ^ rot);
  endfunction

  function automatic logic [TageTagWidth-1:0] tagged_tag(int t, logic [VaddrWidth-1:0] start,
                                                         hist_ckpt_t h);
    return start[11:1] ^ h.folds[t].tag0 ^ {1'b0, h.folds[t].tag1, 1'b0};
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < TageTables; t++)
    for (int i = 0; i < TageTableEntries; i++) begin
      entries[t][i].valid  = 0;
      entries[t][i].useful = 0;
    end
    use_alt   = 8;
    age_count = 0;
  endfunction

  function automatic lookup_t model_lookup(logic [VaddrWidth-1:0] start, hist_ckpt_t h);
    lookup_t l;
    l.start = start;
    l.hist = h;
    l.bim_known = bim_known[bim_idx(start)];
    l.bim = bim_word[bim_idx(start)];
    for (int t = 0; t < TageTables; t++) begin
      l.read[t] = entries[t][tagged_idx(t, start, h)];
      l.tag[t]  = tagged_tag(t, start, h);
    end
    return l;
  endfunction

  function automatic bit is_weak(logic [TageCtrWidth-1:0] c);
    return c == 3'd3 || c == 3'd4;
  endfunction

  // Longest hit provides, the next one is the alternate, the base stands in
  // for a missing one. A provider with a weak counter and useful 0 gives way
  // to the alternate while the use-alternate counter is 8 or more.
  function automatic pred_t model_predict(lookup_t l);
    pred_t p;
    int prov = -1, alt = -1;
    for (int t = 0; t < TageTables; t++)
    if (l.read[t].valid && l.read[t].tag == l.tag[t]) begin
      alt  = prov;
      prov = t;
    end
    p.start = l.start;
    p.hist = l.hist;
    p.bim_known = l.bim_known;
    p.bim = l.bim;
    p.meta = '0;
    p.meta.provider = TageProviderWidth'(prov + 1);
    for (int t = 0; t < TageTables; t++)
    p.meta.free[t] = !l.read[t].valid || l.read[t].useful == 0;
    if (prov >= 0) p.meta.provider_useful = TageUsefulWidth'(l.read[prov].useful);
    for (int s = 0; s < NumSlots; s++) begin
      bit base = l.bim[s][1];
      p.meta.alt_taken[s] = alt >= 0 ? l.read[alt].ctr[s][2] : base;
      p.alt_known[s] = alt >= 0 || l.bim_known;
      if (prov < 0) begin
        p.taken[s] = base;
        p.taken_known[s] = l.bim_known;
      end else begin
        p.meta.provider_ctr[s] = l.read[prov].ctr[s];
        if (is_weak(l.read[prov].ctr[s]) && l.read[prov].useful == 0 && use_alt >= 8) begin
          p.taken[s] = p.meta.alt_taken[s];
          p.taken_known[s] = p.alt_known[s];
          p3_alt_used++;
        end else begin
          p.taken[s] = l.read[prov].ctr[s][2];
          p.taken_known[s] = 1;
        end
      end
    end
    return p;
  endfunction

  // Slots trained by a committed block and their directions
  function automatic void outcome(ftq_entry_t e, output bit trained[NumSlots],
                                  output bit dir[NumSlots]);
    for (int i = 0; i < NumSlots; i++) begin
      trained[i] = 0;
      dir[i] = e.meta.cond_pred[i];
      if (!e.slots[i].valid || e.slots[i].br_type != BrCond) continue;
      if (e.resolve.valid && e.resolve.offset == e.slots[i].offset) begin
        if (e.resolve.br_type != BrCond || e.resolve.false_slot[i]) continue;
        dir[i] = e.resolve.taken;
      end else if (e.resolve.valid && e.resolve.offset < e.slots[i].offset) begin
        continue;
      end else if (e.taken && i > int'(e.taken_slot)) begin
        continue;
      end else if (e.resolve.valid && e.resolve.false_slot[i]) begin
        continue;
      end
      trained[i] = 1;
    end
  endfunction

  function automatic int sat(int v, int lo, int hi);
    return v < lo ? lo : (v > hi ? hi : v);
  endfunction

  // A stale record keeps every effect but its provider counter and useful
  // writes.
  function automatic plan_t model_plan(ftq_entry_t e, bit stale = 0);
    plan_t p;
    bit trained[NumSlots], dir[NumSlots];
    tage_meta_t m = e.meta.tage;
    int prov = int'(m.provider);
    bit good = 0, bad = 0, mispredicted = 0, provider_wrong = 0;
    outcome(e, trained, dir);

    p.bim = e.meta.bim_ctr;
    p.ctr = m.provider_ctr;
    p.use_alt = use_alt;
    for (int i = 0; i < NumSlots; i++) begin
      bit ptaken = m.provider_ctr[i][2];
      if (!trained[i]) continue;
      if (prov == 0) p.bim[i] = 2'(sat(int'(p.bim[i]) + (dir[i] ? 1 : -1), 0, 3));
      if (dir[i] != e.meta.cond_pred[i]) begin
        mispredicted = 1;
        provider_wrong = prov == 0 || ptaken != dir[i];
      end
      if (prov == 0) continue;
      p.ctr[i] = 3'(sat(int'(p.ctr[i]) + (dir[i] ? 1 : -1), 0, 7));
      if (ptaken != m.alt_taken[i]) begin
        if (ptaken == dir[i]) good = 1;
        else bad = 1;
        if (is_weak(m.provider_ctr[i]) && m.provider_useful == 0)
          p.use_alt = sat(p.use_alt + (m.alt_taken[i] == dir[i] ? 1 : -1), 0, 15);
      end
    end
    p.bim_change = p.bim != e.meta.bim_ctr;
    p.ctr_change = prov != 0 && p.ctr != m.provider_ctr && !stale;
    p.useful = int'(m.provider_useful);
    if (bad) p.useful = sat(p.useful - 1, 0, 3);
    else if (good) p.useful = sat(p.useful + 1, 0, 3);
    p.useful_change = prov != 0 && p.useful != int'(m.provider_useful) && !stale;
    p.alloc_attempt = mispredicted && provider_wrong && prov < TageTables;
    p.alloc_table = -1;
    if (p.alloc_attempt)
    for (int t = prov; t < TageTables; t++)
    if (m.free[t]) begin
      p.alloc_table = t;
      break;
    end
    for (int i = 0; i < NumSlots; i++)
    p.alloc_ctr[i] = (trained[i] ? dir[i] : e.meta.cond_pred[i]) ? 3'd4 : 3'd3;
    p.change = p.bim_change || p.ctr_change || p.useful_change || p.alloc_attempt ||
        p.use_alt != use_alt;
    return p;
  endfunction

  function automatic void model_write(ftq_entry_t e, bit stale);
    plan_t p = model_plan(e, stale);
    int prov = int'(e.meta.tage.provider);
    int prior[TageTables];
    int idx;
    if (p.bim_change) begin
      bim_word[bim_idx(e.start)]  = p.bim;
      bim_known[bim_idx(e.start)] = 1;
    end
    for (int t = 0; t < TageTables; t++) prior[t] = entries[t][tagged_idx(t, e.start, e.hist)].useful;
    if (p.alloc_attempt) begin
      age_count++;
      if (age_count == AgePeriod) begin
        age_count = 0;
        agings++;
        for (int t = 0; t < TageTables; t++)
        for (int i = 0; i < TageTableEntries; i++) entries[t][i].useful /= 2;
      end
    end
    if (prov != 0) begin
      idx = tagged_idx(prov - 1, e.start, e.hist);
      if (p.ctr_change) begin
        entries[prov-1][idx].tag = tagged_tag(prov - 1, e.start, e.hist);
        entries[prov-1][idx].ctr = p.ctr;
        entries[prov-1][idx].known = 1;
        provider_writes++;
      end
      if (p.useful_change) begin
        entries[prov-1][idx].valid  = 1;
        entries[prov-1][idx].useful = p.useful;
        useful_writes++;
      end
    end
    if (p.alloc_table >= 0) begin
      idx = tagged_idx(p.alloc_table, e.start, e.hist);
      entries[p.alloc_table][idx].valid = 1;
      entries[p.alloc_table][idx].useful = 0;
      entries[p.alloc_table][idx].known = 1;
      entries[p.alloc_table][idx].tag = tagged_tag(p.alloc_table, e.start, e.hist);
      entries[p.alloc_table][idx].ctr = p.alloc_ctr;
      allocs++;
    end else if (p.alloc_attempt) begin
      for (int t = prov; t < TageTables; t++) begin
        idx = tagged_idx(t, e.start, e.hist);
        entries[t][idx].useful = sat(prior[t] - 1, 0, 3);
      end
      alloc_fails++;
    end
    if (p.use_alt != use_alt) use_alt_moves++;
    use_alt = p.use_alt;
  endfunction

  // whether a record changes anything when trained from its own read
  function automatic bit train_changes(train_t r);
    plan_t p = model_plan(r.entry);
    return p.change;
  endfunction

  function automatic bit check_changes(checked_t c);
    plan_t p = model_plan(c.rec.entry, c.stale);
    return p.change;
  endfunction

  // The record as the update buffer stores it, judged against the last eight
  // records taken. The base word comes from the youngest of them that trained
  // the same word. The provider entry is looked up in the youngest of them
  // that wrote it, by a provider write that was not dropped or by an
  // allocation. If that record left the block's tag, the block trains from
  // the counters and useful counter it left (0 after an allocation). If it
  // left another tag, the entry was taken after the block read it, and the
  // block is stale.
  function automatic checked_t check_record(train_t r);
    checked_t c;
    int prov = int'(r.entry.meta.tage.provider);
    int last = -1;
    bit last_alloc = 0;
    int idx = 0;
    logic [TageTagWidth-1:0] tag = '0;
    logic [TageTagWidth-1:0] left_tag;
    c.rec = r;
    c.stale = 0;
    c.alloc_merge = 0;
    if (prov != 0) begin
      idx = tagged_idx(prov - 1, r.entry.start, r.entry.hist);
      tag = tagged_tag(prov - 1, r.entry.start, r.entry.hist);
    end
    foreach (recent[i]) begin
      if (recent[i].bim_valid && recent[i].bim_idx == bim_idx(r.entry.start))
        c.rec.entry.meta.bim_ctr = recent[i].bim;
      if (prov == 0) continue;
      if (!recent[i].dropped && recent[i].provider == prov && recent[i].idx == idx) begin
        last = i;
        last_alloc = 0;
      end
      if (recent[i].alloc && recent[i].alloc_table == prov - 1 && recent[i].alloc_idx == idx) begin
        last = i;
        last_alloc = 1;
      end
    end
    if (last >= 0) begin
      left_tag = last_alloc ? recent[last].alloc_tag : recent[last].tag;
      if (left_tag != tag) begin
        c.stale = 1;
      end else if (last_alloc) begin
        c.alloc_merge = 1;
        c.rec.entry.meta.tage.provider_ctr = recent[last].alloc_ctr;
        c.rec.entry.meta.tage.provider_useful = '0;
      end else begin
        c.rec.entry.meta.tage.provider_ctr = recent[last].ctr;
        c.rec.entry.meta.tage.provider_useful = TageUsefulWidth'(recent[last].useful);
      end
    end
    return c;
  endfunction

  function automatic void note_push(checked_t c);
    plan_t p = model_plan(c.rec.entry, c.stale);
    ftq_entry_t e = c.rec.entry;
    int prov = int'(e.meta.tage.provider);
    recent_t n;
    n.bim_valid = prov == 0;
    n.bim_idx = bim_idx(e.start);
    n.bim = p.bim;
    n.provider = prov;
    n.dropped = c.stale;
    n.idx = prov != 0 ? tagged_idx(prov - 1, e.start, e.hist) : 0;
    n.tag = prov != 0 ? tagged_tag(prov - 1, e.start, e.hist) : '0;
    n.ctr = p.ctr;
    n.useful = p.useful;
    n.alloc = p.alloc_table >= 0;
    n.alloc_table = p.alloc_table;
    n.alloc_idx = n.alloc ? tagged_idx(p.alloc_table, e.start, e.hist) : 0;
    n.alloc_tag = n.alloc ? tagged_tag(p.alloc_table, e.start, e.hist) : '0;
    n.alloc_ctr = p.alloc_ctr;
    recent.push_back(n);
    if (recent.size() > RecentEntries) void'(recent.pop_front());
    waiting.push_back(c);
    pushes++;
    if (c.stale) stale_pushes++;
    if (c.alloc_merge) alloc_merges++;
  endfunction

  function automatic logic [VaddrWidth-1:0] rand_start();
    logic [VaddrWidth-1:0] s = start_pool[$urandom()%StartPool];
    // upper bits do not take part in the bimodal index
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

  // The history of a recent state, so that trained entries are read again
  function automatic hist_ckpt_t recent_hist();
    int back = int'($urandom() % 4);
    if (back > states.size() - 1) back = states.size() - 1;
    return states[states.size()-1-back].ckpt;
  endfunction

  function automatic tage_meta_t rand_meta();
    tage_meta_t m;
    m.provider = ($urandom() % 5) < 2 ? '0 : TageProviderWidth'(1 + $urandom() % TageTables);
    for (int i = 0; i < NumSlots; i++) begin
      // saturated and weak counters often
      case ($urandom() % 4)
        0: m.provider_ctr[i] = 3'd0;
        1: m.provider_ctr[i] = 3'd7;
        2: m.provider_ctr[i] = 3'd3 + 3'($urandom() % 2);
        default: m.provider_ctr[i] = 3'($urandom());
      endcase
    end
    if (m.provider == '0) m.provider_ctr = '0;
    m.provider_useful = ($urandom() % 2) == 0 ? '0 : 2'($urandom());
    m.alt_taken = 2'($urandom());
    m.free = 6'($urandom() & $urandom());
    return m;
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
    e.hist = recent_hist();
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
      case ($urandom() % 4)
        0: e.meta.bim_ctr[i] = 2'd0;
        1: e.meta.bim_ctr[i] = 2'd3;
        default: e.meta.bim_ctr[i] = 2'($urandom());
      endcase
      e.meta.cond_pred[i] = e.taken && int'(e.taken_slot) == i;
    end
    e.meta.tage = rand_meta();
    // a provider always hit, so it names an entry that training wrote
    if (e.meta.tage.provider != '0 && !entries[e.meta.tage.provider-1][tagged_idx(
            int'(e.meta.tage.provider) - 1, e.start, e.hist
        )].known) begin
      e.meta.tage.provider = '0;
      e.meta.tage.provider_ctr = '0;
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

  // A committed block that P3 predicted, resolved now and then against its prediction
  function automatic train_t train_from(pred_t p);
    train_t r = rand_train();
    r.entry.start = p.start;
    r.entry.hist = p.hist;
    r.entry.meta.bim_ctr = p.bim;
    r.entry.meta.cond_pred = p.taken;
    r.entry.meta.tage = p.meta;
    for (int i = 0; i < NumSlots; i++) r.entry.slots[i].br_type = ($urandom() % 6) == 0 ? BrJump : BrCond;
    r.entry.taken = 0;
    for (int i = NumSlots - 1; i >= 0; i--)
    if (r.entry.slots[i].valid && p.taken[i]) begin
      r.entry.taken = 1;
      r.entry.taken_slot = 1'(i);
    end
    r.entry.resolve = '0;
    if (($urandom() % 3) != 0) begin
      int i = int'($urandom() % NumSlots);
      r.entry.resolve.valid = 1;
      r.entry.resolve.offset = r.entry.slots[i].offset;
      r.entry.resolve.br_type = r.entry.slots[i].br_type;
      r.entry.resolve.taken = ($urandom() % 2) == 0;
    end
    return r;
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
    bit push;
    bit wr;
    train_t wr_rec;
    // reset asserted in the middle of this cycle
    bit reset_in_cycle;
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
    s.push = 0;
    s.wr = 0;
    s.wr_rec = '0;
    s.reset_in_cycle = 0;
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
    chk_load_i = 1'b0;
    chk_push_i = 1'b0;
    wr_valid_i = 1'b0;
    wr_i = '0;
  endtask

  task automatic check_p3();
    for (int i = 0; i < NumSlots; i++) begin
      if (p3_pred.taken_known[i] && p3_taken_o[i] !== p3_pred.taken[i])
        $fatal(1, "P3 slot %0d taken %b, want %b (start %h provider %0d, cycle %0d)", i,
               p3_taken_o[i], p3_pred.taken[i], p3_pred.start, p3_pred.meta.provider, cycle);
      if (p3_pred.alt_known[i] && p3_meta_o.alt_taken[i] !== p3_pred.meta.alt_taken[i])
        $fatal(1, "P3 slot %0d alternate %b, want %b (start %h, cycle %0d)", i,
               p3_meta_o.alt_taken[i], p3_pred.meta.alt_taken[i], p3_pred.start, cycle);
    end
    if (p3_pred.bim_known && p3_ctr_o !== p3_pred.bim)
      $fatal(1, "P3 base counters %h, want %h (start %h, cycle %0d)", p3_ctr_o, p3_pred.bim,
             p3_pred.start, cycle);
    if (p3_meta_o.provider !== p3_pred.meta.provider ||
        p3_meta_o.provider_ctr !== p3_pred.meta.provider_ctr ||
        p3_meta_o.provider_useful !== p3_pred.meta.provider_useful ||
        p3_meta_o.free !== p3_pred.meta.free)
      $fatal(
          1,
          "P3 provider %0d ctr %h useful %0d free %b, want %0d ctr %h useful %0d free %b (start %h, cycle %0d)",
          p3_meta_o.provider,
          p3_meta_o.provider_ctr,
          p3_meta_o.provider_useful,
          p3_meta_o.free,
          p3_pred.meta.provider,
          p3_pred.meta.provider_ctr,
          p3_pred.meta.provider_useful,
          p3_pred.meta.free,
          p3_pred.start,
          cycle
      );
    p3_checked++;
    if (p3_pred.meta.provider != 0) p3_tagged++;
  endtask

  // Drive at the falling edge, check 1 ns later, update the model at the rising
  // edge. A write takes the oldest waiting record, as the update buffer does,
  // and in reset the bench drives whatever the case gives. The step loads
  // s.chk and answers for, and pushes, the record of the step before.
  task automatic step(stim_t s);
    checked_t chk = check_record(held_rec);
    train_t fwd = chk.rec;
    bit changes = held_valid && check_changes(chk);
    bit push = held_valid && held_push;
    if (s.wr && rst_ni) begin
      if (waiting.size() == 0) $fatal(1, "bench: a write with no record waiting (cycle %0d)", cycle);
      s.wr_rec = waiting[0].rec;
    end
    if (push && changes && rst_ni && waiting.size() >= RecentEntries)
      $fatal(1, "bench: a record taken while eight wait (cycle %0d)", cycle);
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
    chk_load_i = 1'b1;
    chk_push_i = push;
    wr_valid_i = s.wr;
    wr_i = s.wr_rec;
    #1;

    if (ckpt_o !== states[$].ckpt)
      $fatal(
          1,
          "ckpt: got ptr %0d recent %h path %h folds %h leaving %h, want ptr %0d recent %h path %h folds %h leaving %h (%0d bits, cycle %0d)",
          ckpt_o.ptr,
          ckpt_o.recent,
          ckpt_o.path,
          ckpt_o.folds,
          ckpt_o.leaving,
          states[$].ckpt.ptr,
          states[$].ckpt.recent,
          states[$].ckpt.path,
          states[$].ckpt.folds,
          states[$].ckpt.leaving,
          states[$].len,
          cycle
      );

    if (held_valid && chk_meta_o !== fwd.entry.meta)
      $fatal(1, "chk_meta_o base %h provider ctr %h useful %0d, want %h %h %0d (start %h, cycle %0d)",
             chk_meta_o.bim_ctr, chk_meta_o.tage.provider_ctr, chk_meta_o.tage.provider_useful,
             fwd.entry.meta.bim_ctr, fwd.entry.meta.tage.provider_ctr,
             fwd.entry.meta.tage.provider_useful, held_rec.entry.start, cycle);
    if (held_valid && fwd.entry.meta !== held_rec.entry.meta) forwards++;
    if (chk_change_o !== changes)
      $fatal(
          1,
          "chk_change_o %b for entry start %h slots %p taken %b/%0d ctr %h tage %p resolve %p use_alt %0d (cycle %0d)",
          chk_change_o,
          held_rec.entry.start,
          held_rec.entry.slots,
          held_rec.entry.taken,
          held_rec.entry.taken_slot,
          held_rec.entry.meta.bim_ctr,
          held_rec.entry.meta.tage,
          held_rec.entry.resolve,
          use_alt,
          cycle
      );
    if (held_valid) begin
      if (changes) change_seen++;
      else change_clear++;
      if (chk.stale) stale_checks++;
    end

    if (p3_valid) check_p3();

    if (s.reset_in_cycle) begin
      #2 rst_ni = 1'b0;
      reset_model_state();
    end

    @(posedge clk_i);
    if (rst_ni) begin
      if (s.p2_fire) begin
        p3_valid = 1;
        p3_pred  = model_predict(p2_look);
        if (p3_pred.taken_known == '1 && p3_pred.alt_known == '1) begin
          predicted.push_back(p3_pred);
          if (predicted.size() > 32) void'(predicted.pop_front());
        end
      end
      if (s.flush) p2_valid = 0;
      else if (s.p1_fire) begin
        p2_valid = 1;
        p2_look  = model_lookup(s.p1_pc, states[$].ckpt);
      end else if (s.p2_fire) p2_valid = 0;
      if (s.wr) begin
        model_write(waiting[0].rec.entry, waiting[0].stale);
        if (waiting[0].stale) begin
          plan_t kept = model_plan(waiting[0].rec.entry);
          if (kept.ctr_change || kept.useful_change) stale_writes++;
        end
        void'(waiting.pop_front());
        writes++;
      end
      if (push && changes) note_push(chk);
      held_valid = 1;
      held_push = s.push;
      held_rec = s.chk;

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
    end
    @(negedge clk_i);
  endtask

  // P3 outputs are defined only once a block has fired from P2, so they are
  // not checked between a reset and the first P2 fire after it.
  function automatic void reset_model_state();
    hist_reset();
    model_reset();
    p2_valid = 0;
    p3_valid = 0;
    predicted.delete();
    recent.delete();
    waiting.delete();
    held_valid = 0;
    held_push = 0;
  endfunction

  task automatic do_reset(int unsigned cycles = 3);
    idle();
    #1 rst_ni = 1'b0;
    reset_model_state();
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // A training write for an entry that changes something
  function automatic train_t rand_write();
    train_t r;
    do r = rand_train(); while (!train_changes(r));
    return r;
  endfunction

  // A training write that changes the base word
  function automatic train_t rand_base_write();
    train_t r;
    plan_t  p;
    do begin
      r = rand_train();
      r.entry.meta.tage.provider = '0;
      r.entry.meta.tage.provider_ctr = '0;
      p = model_plan(r.entry);
    end while (!p.bim_change);
    return r;
  endfunction

  // take the held record and write every waiting record
  task automatic drain();
    stim_t s;
    while (waiting.size() > 0 || (held_valid && held_push)) begin
      s = quiet();
      s.wr = waiting.size() > 0;
      step(s);
    end
  endtask

  // take a record into the buffer and write it, with nothing else waiting
  task automatic commit_now(train_t r);
    stim_t s;
    drain();
    s = quiet();
    s.chk = r;
    s.push = 1;
    step(s);
    drain();
  endtask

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

  // Restarts and repairs back to back, each from a checkpoint taken several
  // updates earlier, so the folds come only from the checkpoint's leaving bits
  task automatic case_back_to_back_restarts();
    stim_t s;
    for (int i = 0; i < 200; i++) begin
      s = quiet();
      s.restart = (i % 2) == 0;
      s.restart_base = pick_base(12);
      s.restart_upd = rand_upd();
      s.restart_upd.count = 2'd1 + 2'(i % 2);
      s.repair = !s.restart;
      s.repair_base = pick_base(2);
      s.repair_upd = rand_upd();
      step(s);
      if ((i % 5) == 0) repeat (3) step(spec_stim(rand_upd()));
    end
  endtask

  // Write then read, a write while P2 holds an older read of the same word, aliasing starts
  task automatic case_bimodal();
    stim_t s;
    train_t r;
    for (int n = 0; n < StartPool * 4; n++) begin
      logic [VaddrWidth-1:0] start;
      start = start_pool[n%StartPool];
      r = rand_base_write();
      r.entry.start = start;
      commit_now(r);
      // read it back through P1, P2 and P3, with the start's upper bits changed
      s = quiet();
      s.p1_valid = 1;
      s.p1_pc = start ^ (48'(n) << 24);
      s.p1_fire = 1;
      step(s);
      s = quiet();
      s.p2_fire = 1;
      step(s);
      s = quiet();
      step(s);
      if (!p3_valid || !p3_pred.bim_known || bim_idx(p3_pred.start) != bim_idx(start))
        $fatal(1, "bench: P3 does not hold the word just written");
      // read, stall P2 over writes to the same word, then move on
      s = quiet();
      s.p1_valid = 1;
      s.p1_pc = start;
      s.p1_fire = 1;
      s.chk = rand_base_write();
      s.chk.entry.start = start;
      s.push = 1;
      step(s);
      s = quiet();
      s.wr = waiting.size() > 0;
      s.chk = rand_write();
      s.chk.entry.start = start ^ 48'h10_0000;
      s.push = n % 2;
      step(s);
      s = quiet();
      s.wr = waiting.size() > 0;
      step(s);
      s = quiet();
      s.p2_fire = 1;
      step(s);
      s = quiet();
      step(s);
    end
  endtask

  // Allocation attempts back to back past the aging period, on a few contexts
  // that are read again afterwards
  task automatic case_aging();
    stim_t s;
    train_t r;
    int target = agings + 1;
    drain();
    while (agings < target) begin
      s = quiet();
      r = rand_train();
      r.entry.start = start_pool[$urandom()%4];
      r.entry.slots[0].valid = 1;
      r.entry.slots[0].br_type = BrCond;
      r.entry.resolve = '0;
      r.entry.resolve.valid = 1;
      r.entry.resolve.offset = r.entry.slots[0].offset;
      r.entry.resolve.br_type = BrCond;
      r.entry.resolve.taken = !r.entry.meta.cond_pred[0];
      r.entry.meta.tage.provider = TageProviderWidth'($urandom() % TageTables);
      r.entry.meta.tage.provider_ctr[0][2] = r.entry.meta.cond_pred[0];
      if (r.entry.meta.tage.provider == '0) r.entry.meta.tage.provider_ctr = '0;
      else if (!entries[r.entry.meta.tage.provider-1][tagged_idx(
              int'(r.entry.meta.tage.provider) - 1, r.entry.start, r.entry.hist
          )].known)
        r.entry.meta.tage.provider = '0;
      s.chk = r;
      s.push = 1;
      s.wr = waiting.size() > 0;
      step(s);
    end
    drain();
  endtask

  // predict a block, then commit it with its conditional slots resolved as
  // predicted
  task automatic predict_committed(logic [VaddrWidth-1:0] start, train_t shape, output train_t r);
    stim_t s;
    s = quiet();
    s.p1_valid = 1;
    s.p1_pc = start;
    s.p1_fire = 1;
    step(s);
    s = quiet();
    s.p2_fire = 1;
    step(s);
    r = train_from(p3_pred);
    r.entry.slots = shape.entry.slots;
    for (int k = 0; k < NumSlots; k++) r.entry.slots[k].br_type = BrCond;
    r.entry.taken = 0;
    for (int k = NumSlots - 1; k >= 0; k--)
      if (r.entry.slots[k].valid && p3_pred.taken[k]) begin
        r.entry.taken = 1;
        r.entry.taken_slot = 1'(k);
      end
    r.entry.resolve = '0;
  endtask

  // A block predicted and committed again and again with the predicted
  // outcome must stop changing anything, as a steady loop does
  task automatic case_steady();
    train_t r;
    int     changes;
    for (int n = 0; n < 16; n++) begin
      logic [VaddrWidth-1:0] start = start_pool[n%StartPool];
      train_t shape = rand_train();
      changes = 0;
      for (int i = 0; i < 24; i++) begin
        predict_committed(start, shape, r);
        if (i >= 16 && check_changes(check_record(r))) changes++;
        commit_now(r);
      end
      if (changes != 0)
        $fatal(1, "bench: a block trained with its own outcome still changes after 16 rounds");
      steady_blocks++;
    end
  endtask

  // A loop block in flight many times over. Every copy read the same counters
  // at prediction and the copies reach training back to back, before any of
  // their writes lands. Only the copies that still step a counter may change
  // anything, and once their writes land the block reads the settled values.
  task automatic case_in_flight();
    stim_t  s;
    train_t r;
    int     late_changes;
    for (int n = 0; n < 16; n++) begin
      logic [VaddrWidth-1:0] start = start_pool[n%StartPool];
      train_t shape = rand_train();
      drain();
      predict_committed(start, shape, r);
      late_changes = 0;
      for (int i = 0; i < 12; i++) begin
        s = quiet();
        s.chk = r;
        s.push = 1;
        step(s);
        // the copies before this one are in the ring now, and a 3-bit counter
        // steps at most seven times
        if (check_changes(check_record(r)) && i >= 7) late_changes++;
      end
      if (late_changes != 0)
        $fatal(1, "bench: %0d copies of one block still changed after the seventh", late_changes);
      drain();
      s = quiet();
      s.p1_valid = 1;
      s.p1_pc = start;
      s.p1_fire = 1;
      step(s);
      s = quiet();
      s.p2_fire = 1;
      step(s);
      r.entry.meta.bim_ctr = p3_pred.bim;
      r.entry.meta.tage = p3_pred.meta;
      if (p3_pred.taken != r.entry.meta.cond_pred || check_changes(check_record(r)))
        $fatal(1, "bench: block %h not settled after its copies were written", start);
      in_flight_cases++;
    end
  endtask

  // A full block whose only slot, a conditional branch in slot 0, was
  // predicted not taken and went taken, with zero metadata
  function automatic train_t slot0_taken_record(logic [VaddrWidth-1:0] start, hist_ckpt_t hist);
    train_t r = rand_train();
    r.entry.start = start;
    r.entry.hist = hist;
    r.entry.len = BlockLenWidth'(BlockParcels);
    r.entry.slots = '0;
    r.entry.slots[0].valid = 1'b1;
    r.entry.slots[0].br_type = BrCond;
    r.entry.taken = 1'b0;
    r.entry.taken_slot = 1'b0;
    r.entry.meta = '0;
    r.entry.resolve = '0;
    r.entry.resolve.valid = 1'b1;
    r.entry.resolve.br_type = BrCond;
    r.entry.resolve.taken = 1'b1;
    return r;
  endfunction

  // Slot 0 predicted not taken went taken, with no tagged provider and only
  // table t free, so the record allocates in t. The fields are fixed, so a
  // repeated record writes the same RAM words. The base counter is already
  // taken and saturated, so a copy that the ring brings up to date writes the
  // same words as the first.
  function automatic train_t alloc_record(logic [VaddrWidth-1:0] start, int t);
    train_t r = slot0_taken_record(start, '0);
    plan_t  p;
    r.entry.meta.bim_ctr[0] = 2'd3;
    r.entry.meta.tage.free = TageTables'(1 << t);
    p = model_plan(r.entry);
    if (p.alloc_table != t)
      $fatal(1, "bench: allocation record for table %0d goes to %0d", t, p.alloc_table);
    return r;
  endfunction

  // P1 fires a start on the current history, P2 fires in the next cycle
  task automatic lookup_now(logic [VaddrWidth-1:0] start, bit spec = 0);
    stim_t s = quiet();
    s.p1_valid = 1;
    s.p1_pc = start;
    s.p1_fire = 1;
    s.p2_fire = p2_valid;
    s.spec = spec;
    s.spec_upd = rand_upd();
    step(s);
    s = quiet();
    s.p2_fire = 1;
    step(s);
  endtask

  // Starts whose entries on the history right after reset (all zero) fill
  // every tagged table. The RAMs keep those tags over a reset, so a lookup
  // after it hits unless the valid bits were cleared.
  task automatic case_reset_tagged();
    localparam int Starts = 4;
    stim_t s;
    logic [VaddrWidth-1:0] starts[Starts];
    int found = 0;
    // On that history every table indexes a start alike, so the starts must
    // differ in index, or one would take the other's entries.
    for (int i = 0; i < StartPool && found < Starts; i++) begin
      bit clash = 0;
      for (int n = 0; n < found; n++)
      if (tagged_idx(0, start_pool[i], '0) == tagged_idx(0, starts[n], '0)) clash = 1;
      if (!clash) begin
        starts[found] = start_pool[i];
        found++;
      end
    end
    if (found < Starts) $fatal(1, "bench: no %0d starts with distinct indexes", Starts);
    do_reset(2);

    // read port idle, only records taken and written, history and checks compared
    for (int i = 0; i < Starts * TageTables; i++) begin
      s = quiet();
      s.chk = alloc_record(starts[i%Starts], i / Starts);
      s.push = 1;
      s.wr = waiting.size() > 0;
      step(s);
    end
    drain();
    for (int n = 0; n < Starts; n++) begin
      lookup_now(starts[n]);
      step(quiet());
      if (p3_pred.meta.provider != TageProviderWidth'(TageTables))
        $fatal(1, "bench: start %h does not hit in the longest table", starts[n]);
    end

    // reset while P2 holds a hit, P1 waits and a write has the port
    s = quiet();
    s.p1_valid = 1;
    s.p1_pc = starts[0];
    s.p1_fire = 1;
    s.chk = alloc_record(starts[2], 5);
    s.push = 1;
    step(s);
    s = quiet();
    s.p1_valid = 1;
    s.p1_pc = starts[1];
    step(s);
    s = quiet();
    s.p1_valid = 1;
    s.p1_pc = starts[1];
    s.wr = 1;
    s.chk = rand_train();
    s.reset_in_cycle = 1;
    step(s);

    // nothing is taken while reset is held: allocations, lookups, history updates
    for (int i = 0; i < 3; i++) begin
      s = quiet();
      s.p1_valid = 1;
      s.p1_pc = starts[i];
      s.p1_fire = i != 1;
      s.p2_fire = 1;
      s.spec = 1;
      s.spec_upd = rand_upd();
      s.repair = i == 1;
      s.repair_upd = rand_upd();
      s.wr = 1;
      s.wr_rec = alloc_record(starts[i], i);
      s.chk = rand_train();
      step(s);
    end
    idle();
    rst_ni = 1'b1;

    // a lookup in the first cycle after reset misses in every table, and P3
    // keeps its result while the read port is idle
    lookup_now(starts[0], 1);
    repeat (20) begin
      s = quiet();
      s.chk = rand_train();
      step(s);
    end
    if (p3_pred.meta.provider != 0) $fatal(1, "bench: the model hit right after reset");

    // a plain reset, a stretch with the read port idle, then allocations for
    // two starts only: the other two must still miss
    do_reset(2);
    repeat (30) begin
      s = quiet();
      s.chk = rand_train();
      step(s);
    end
    for (int i = 0; i < 2 * 3; i++) begin
      s = quiet();
      s.chk = alloc_record(starts[i%2], i / 2);
      s.push = 1;
      s.wr = waiting.size() > 0;
      step(s);
    end
    drain();
    for (int n = 0; n < Starts; n++) begin
      lookup_now(starts[n]);
      step(quiet());
      if ((p3_pred.meta.provider != 0) != (n < 2))
        $fatal(
            1,
            "bench: start %h provider %0d after the second reset",
            starts[n],
            p3_pred.meta.provider
        );
    end
    reset_cases++;
  endtask

  // A block that P3 found in a tagged table, whose slot 0 was predicted not
  // taken on the alternate's word and went taken, so the provider was right
  function automatic train_t taken_record(pred_t p);
    train_t r = slot0_taken_record(p.start, p.hist);
    r.entry.meta.bim_ctr = p.bim_known ? p.bim : '0;
    r.entry.meta.tage = p.meta;
    r.entry.meta.tage.alt_taken = '0;
    return r;
  endfunction

  task automatic expect_provider(logic [VaddrWidth-1:0] start, int provider,
                                 logic [NumSlots-1:0][TageCtrWidth-1:0] ctr, int useful,
                                 string what);
    lookup_now(start);
    if (int'(p3_meta_o.provider) != provider ||
        (provider != 0 && (p3_meta_o.provider_ctr !== ctr ||
                           int'(p3_meta_o.provider_useful) != useful)))
      $fatal(1, "%s: start %h provider %0d ctr %h useful %0d, want %0d ctr %h useful %0d", what,
             start, p3_meta_o.provider, p3_meta_o.provider_ctr, p3_meta_o.provider_useful,
             provider, ctr, useful);
  endtask

  // Block A hits its entry in table t and is read, then block B's record and
  // A's record are taken in that order. On the history right after reset
  // every table indexes a start by bits 10:1 ^ 20:11 and tags it by bits
  // 11:1, so flipping start bits 1 and 11 keeps the index and changes the
  // tag, and flipping bit 1 alone changes both. The kinds:
  //   0  B allocates A's entry, so A's counter and useful writes are dropped
  //   1  B allocates the same index in another table, both apply
  //   2  B allocates another index of table t, both apply
  //   3  as 0, with a record of A that changes only the useful counter
  //   4  B is A's own block, read before the entry was written and
  //      allocating it again, so A trains from B's new entry
  task automatic case_stale_provider();
    localparam int Kinds = 5;
    stim_t    s;
    train_t   rec_a;
    train_t   rec_b;
    plan_t    plan_a;
    plan_t    plan_b;
    checked_t checked;
    for (int round = 0; round < Kinds * TageTables; round++) begin
      int kind = round / TageTables;
      int t = round % TageTables;
      int t_b = kind == 1 ? (t + 1 + round % (TageTables - 1)) % TageTables : t;
      logic [VaddrWidth-1:0] start_a = start_pool[round%StartPool];
      logic [VaddrWidth-1:0] start_b = kind == 4 ? start_a : start_a ^ (kind == 2 ? 48'h2 : 48'h802);

      do_reset(2);
      rec_b = alloc_record(start_b, t_b);
      plan_b = model_plan(rec_b.entry);
      commit_now(alloc_record(start_a, t));
      if (kind == 4) begin
        lookup_now(start_a);
        commit_now(taken_record(p3_pred));
      end
      lookup_now(start_a);
      if (int'(p3_meta_o.provider) != t + 1)
        $fatal(1, "bench: start %h does not hit table %0d", start_a, t);
      rec_a = taken_record(p3_pred);
      // counter saturated in its direction, so only the useful counter moves
      if (kind == 3) rec_a.entry.meta.tage.provider_ctr = '1;

      s = quiet();
      s.chk = rec_b;
      s.push = 1;
      step(s);
      s = quiet();
      s.chk = rec_a;
      s.push = 1;
      step(s);
      checked = check_record(rec_a);
      plan_a = model_plan(checked.rec.entry, checked.stale);
      if (checked.stale != (kind == 0 || kind == 3) || (kind == 4 && !checked.alloc_merge) ||
          plan_a.alloc_table >= 0)
        $fatal(1, "bench: kind %0d table %0d, record of A stale %b merged %b allocating %0d", kind,
               t, checked.stale, checked.alloc_merge, plan_a.alloc_table);
      if (kind == 4 && checked.rec.entry.meta.tage.provider_ctr != plan_b.alloc_ctr)
        $fatal(1, "bench: A not trained from B's allocation");
      drain();

      if (kind != 4)
        expect_provider(start_b, t_b + 1, plan_b.alloc_ctr, 0, "entry allocated by B");
      if (checked.stale)
        expect_provider(start_a, 0, '0, 0, "entry of A after B took it");
      else
        expect_provider(start_a, t + 1, plan_a.ctr, plan_a.useful, "entry of A trained");
      stale_cases++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  // focus: 0 random records and starts, 1 records of predicted blocks on a
  // small set of starts with a slowly moving history. Each of the four starts
  // has a partner with bits 1 and 11 flipped, which has the same index and
  // another tag in every table, so allocations take entries that older blocks
  // in flight still hit.
  task automatic random_phase(int unsigned cycles, int focus = 0);
    stim_t s;
    for (int unsigned n = 0; n < cycles; n++) begin
      s = quiet();
      s.chk = (focus != 0 && predicted.size() > 0 && ($urandom() % 2) == 0) ?
          train_from(predicted[$urandom()%predicted.size()]) : rand_train();
      // now and then the partner of a predicted block allocates its provider
      // entry before the block is trained
      if (focus != 0 && predicted.size() > 0 && ($urandom() % 16) == 0) begin
        pred_t victim = predicted[$urandom()%predicted.size()];
        if (victim.meta.provider != '0) begin
          s.chk = alloc_record(victim.start ^ 48'h802, int'(victim.meta.provider) - 1);
          s.chk.entry.hist = victim.hist;
        end
      end
      // the update buffer holds eight records
      s.push = ($urandom() % 3) != 0 &&
          waiting.size() + ((held_valid && held_push) ? 1 : 0) < RecentEntries;
      s.flush = ($urandom() % 30) == 0;
      s.wr = !s.flush && waiting.size() > 0 && ($urandom() % (focus != 0 ? 3 : 5)) == 0;
      s.p2_fire = p2_valid && !s.flush && ($urandom() % 10) < 7;
      s.p1_valid = ($urandom() % 10) < 8;
      s.p1_pc = focus != 0 ? start_pool[$urandom()%4] ^ (($urandom() % 4) == 0 ? 48'h802 : 48'h0) :
          rand_start();
      s.p1_fire = s.p1_valid && !s.flush && !s.wr && (!p2_valid || s.p2_fire) &&
          ($urandom() % 10) < 8;
      s.spec = s.p1_fire && ($urandom() % (focus != 0 ? 40 : 10)) != 0;
      s.spec_upd = rand_upd();
      if (focus != 0) begin
        s.spec_upd.count = ($urandom() % 8) == 0 ? 2'd1 : 2'd0;
        s.spec_upd.path_valid = 0;
      end
      s.repair = ($urandom() % 12) == 0;
      s.repair_base = pick_base(3);
      s.repair_upd = rand_upd();
      // mostly short wrong paths, so the history still grows and wraps
      s.restart = ($urandom() % 20) == 0;
      s.restart_base = pick_base(($urandom() % 8) == 0 ? WrongPathBits : 4);
      s.restart_upd = rand_upd();
      if (focus != 0) begin
        s.repair_upd.count = 0;
        s.restart_upd.count = 0;
        s.repair_upd.path_valid = 0;
        s.restart_upd.path_valid = 0;
      end
      step(s);
    end
  endtask

  initial begin
    int unsigned seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    for (int i = 0; i < StartPool; i++) begin
      start_pool[i] = {$urandom(), $urandom()};
      start_pool[i][0] = 1'b0;
    end
    foreach (bim_known[i]) bim_known[i] = 0;
    for (int t = 0; t < TageTables; t++)
    for (int i = 0; i < TageTableEntries; i++) entries[t][i].known = 0;
    idle();
    hist_reset();
    model_reset();
    @(negedge clk_i);
    do_reset();
    case_first_cycle_and_wrap();
    case_priority();
    case_back_to_back_restarts();
    case_bimodal();
    random_phase(RandomCycles / 2);
    random_phase(RandomCycles, 1);
    case_aging();
    case_steady();
    case_in_flight();
    random_phase(RandomCycles / 2, 1);
    case_reset_tagged();
    case_stale_provider();
    random_phase(RandomCycles / 4, 1);
    // reset in the middle of traffic, then an update in the first cycle after it
    do_reset(2);
    random_phase(RandomCycles / 2);
    random_phase(RandomCycles / 2, 1);
    $display("updates %0d speculative, %0d repairs, %0d restarts, %0d buffer wraps, %0d bits",
             spec_count, repair_count, restart_count, wraps, states[$].len);
    $display("training %0d writes, chk_change_o %0d checked, %0d set and %0d clear", writes,
             change_seen + change_clear, change_seen, change_clear);
    $display(
        "tagged %0d allocations, %0d failed, %0d counter writes, %0d useful writes, %0d agings, %0d use-alternate moves",
        allocs, alloc_fails, provider_writes, useful_writes, agings, use_alt_moves);
    $display("P3 %0d blocks checked, %0d with a tagged provider, %0d slots on the alternate",
             p3_checked, p3_tagged, p3_alt_used);
    $display("%0d blocks trained with their own outcome settled", steady_blocks);
    $display("%0d records taken into the buffer, %0d checks trained from a buffered record, %0d in-flight loops settled",
             pushes, forwards, in_flight_cases);
    $display("%0d checks and %0d records taken on an entry taken since the read, %0d provider writes dropped, %0d records trained from an allocation, %0d taken-entry cases",
             stale_checks, stale_pushes, stale_writes, alloc_merges, stale_cases);
    if (p3_tagged < 1000 || reset_cases == 0 || allocs == 0 || alloc_fails == 0 || agings == 0 ||
        p3_alt_used == 0 || use_alt_moves == 0 || forwards == 0 || in_flight_cases == 0 ||
        stale_pushes == 0 || stale_writes == 0 || alloc_merges == 0 || stale_cases == 0)
      $fatal(1, "bench: a tagged-table case was not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
