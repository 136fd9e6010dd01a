// Block shape, history and return-stack checks on the trace port
class cu_trace_checker;

  typedef struct {
    int ptr;
    logic [GhistRecentWidth-1:0] recent;
    logic [PathHistWidth-1:0] path;
    int depth;
    longint unsigned top;
    bit top_known;
  } hist_state_t;

  // return stack along the predicted path, bottom first
  typedef struct {
    int size;
    longint unsigned addr[RasEntries];
    bit known[RasEntries];
  } ras_model_t;

  // uncommitted blocks in FTQ order and whether each pushed
  typedef struct {
    int key;
    bit pushed;
  } live_block_t;

  virtual cu_tb_if vif;
  cu_coverage cov;

  pred_trace_t records[128];
  bit have[128];
  ras_model_t stacks[128];
  live_block_t live[$];

  bit expect_restart;
  hist_state_t expected;
  ras_model_t restart_stack;
  string restart_text;

  int errors;
  int traced;
  int restarts_checked;
  int chain_checked;
  int chain_breaks;
  int ras_overflows;
  int tops_checked;
  int tops_unknown;
  int shapes_checked;

  function new(virtual cu_tb_if vif, cu_coverage cov);
    this.vif = vif;
    this.cov = cov;
    reset();
  endfunction

  function void reset();
    foreach (have[i]) have[i] = 0;
    expect_restart = 0;
    live.delete();
  endfunction

  static function void model_push(ref ras_model_t m, input longint unsigned addr, bit known);
    if (m.size == RasEntries) begin
      for (int i = 0; i < RasEntries - 1; i++) begin
        m.addr[i]  = m.addr[i+1];
        m.known[i] = m.known[i+1];
      end
      m.size--;
    end
    m.addr[m.size]  = addr & 64'hFFFF_FFFF_FFFF;
    m.known[m.size] = known;
    m.size++;
  endfunction

  static function void model_pop(ref ras_model_t m);
    if (m.size > 0) m.size--;
  endfunction

  static function void forget_below_top(ref ras_model_t m);
    for (int i = 0; i < m.size - 1; i++) m.known[i] = 0;
  endfunction

  // a stack of the given depth with nothing known
  static function ras_model_t unknown_stack(int depth);
    ras_model_t m;
    m.size = depth;
    for (int i = 0; i < RasEntries; i++) begin
      m.addr[i]  = 0;
      m.known[i] = 0;
    end
    return m;
  endfunction

  // stack after a block runs as predicted
  static function ras_model_t stack_after(ras_model_t m, pred_trace_t t);
    for (int i = 0; i < NumSlots; i++) begin
      br_slot_t slot;
      slot = t.slots[i];
      if (!slot.valid || !(t.taken && int'(t.taken_slot) == i)) continue;
      if (slot.br_type == BrCall || slot.br_type == BrIndCall)
        model_push(m, longint'(t.start) + 2 * longint'(slot.offset) + (slot.rvc ? 2 : 4), 1);
      else if (slot.br_type == BrRet) model_pop(m);
      break;
    end
    return m;
  endfunction

  static function bit block_pushes(pred_trace_t t);
    for (int i = 0; i < NumSlots; i++) begin
      if (t.slots[i].valid && t.taken && int'(t.taken_slot) == i)
        return t.slots[i].br_type == BrCall || t.slots[i].br_type == BrIndCall;
    end
    return 0;
  endfunction

  function int live_pushes();
    int n;
    n = 0;
    foreach (live[i]) n += int'(live[i].pushed);
    return n;
  endfunction

  // drop the blocks after the one with this key
  function void cut_after(int k);
    foreach (live[i]) begin
      if (live[i].key == k) begin
        while (live.size() > i + 1) void'(live.pop_back());
        return;
      end
    end
  endfunction

  function void check_top(pred_trace_t t, ras_model_t m);
    int depth;
    depth = int'(t.ras_depth);
    if (depth == 0 || m.size != depth) return;
    if (!m.known[depth-1]) begin
      tops_unknown++;
      return;
    end
    tops_checked++;
    if (longint'(t.ras_top) != m.addr[depth-1])
      fail($sformatf(
           "block %0d.%0d at %h: ras_top %h, expected %h at depth %0d",
           t.ptr.wrap,
           t.ptr.idx,
           t.start,
           t.ras_top,
           m.addr[depth-1],
           depth
           ));
  endfunction

  function void on_commit(ftq_ptr_t ptr);
    int k;
    k = key(ptr);
    foreach (live[i]) begin
      if (live[i].key == k) begin
        for (int j = 0; j <= i; j++) void'(live.pop_front());
        return;
      end
    end
  endfunction

  // parcel just past a slot's branch, within the block limit
  static function int slot_end(br_slot_t slot);
    int last;
    last = int'(slot.offset) + (slot.rvc ? 1 : 2);
    return last < BlockParcels ? last : BlockParcels;
  endfunction

  function void check_shape(pred_trace_t t);
    string where;
    int len;
    logic [VaddrWidth-1:0] fallthrough;
    shapes_checked++;
    where = $sformatf("block %0d.%0d at %h", t.ptr.wrap, t.ptr.idx, t.start);
    len   = int'(t.len);
    if (len == 0 || len > BlockParcels) fail($sformatf("%s: length %0d", where, len));

    // each slot
    for (int i = 0; i < NumSlots; i++) begin
      br_slot_t slot;
      slot = t.slots[i];
      if (!slot.valid) continue;
      if (!(slot.br_type inside {BrCond, BrJump, BrCall, BrRet, BrInd, BrIndCall}))
        fail($sformatf("%s: slot %0d type code %0d", where, i, slot.br_type));
      if (int'(slot.offset) >= len)
        fail($sformatf("%s: slot %0d offset %0d outside length %0d", where, i, slot.offset, len));
    end

    // slot order
    for (int i = 1; i < NumSlots; i++) begin
      if (!t.slots[i].valid) continue;
      if (!t.slots[i-1].valid)
        fail($sformatf("%s: slot %0d valid without slot %0d", where, i, i - 1));
      else if (t.slots[i].offset <= t.slots[i-1].offset)
        fail($sformatf(
             "%s: slot %0d offset %0d not above slot %0d offset %0d",
             where,
             i,
             t.slots[i].offset,
             i - 1,
             t.slots[i-1].offset
             ));
    end
    if (t.slots[NumSlots-1].valid && len > slot_end(t.slots[NumSlots-1]))
      fail($sformatf(
           "%s: length %0d runs past the second branch ending at %0d",
           where,
           len,
           slot_end(
               t.slots[NumSlots-1]
           )
           ));

    // block end and successor
    if (t.taken) begin
      br_slot_t slot;
      slot = t.slots[t.taken_slot];
      if (!slot.valid) fail($sformatf("%s: taken slot %0d not valid", where, t.taken_slot));
      else if (len != slot_end(slot))
        fail($sformatf(
             "%s: length %0d, taken slot %0d at offset %0d (rvc %0d) ends at %0d",
             where,
             len,
             t.taken_slot,
             slot.offset,
             slot.rvc,
             slot_end(
                 slot
             )
             ));
    end else begin
      fallthrough = t.start + VaddrWidth'(2 * len);
      if (t.target != fallthrough)
        fail($sformatf("%s: not taken, target %h, expected %h", where, t.target, fallthrough));
    end
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR %0t trace: %s", $time, msg);
  endfunction

  static function int key(ftq_ptr_t p);
    return int'({p.wrap, p.idx});
  endfunction

  static function hist_state_t state_of(pred_trace_t t);
    hist_state_t s;
    s.ptr = int'(t.ghist_ptr);
    s.recent = t.ghist_recent;
    s.path = t.path;
    s.depth = int'(t.ras_depth);
    s.top = longint'(t.ras_top);
    s.top_known = 1;
    return s;
  endfunction

  static function void shift(ref hist_state_t s, input bit b);
    s.ptr = (s.ptr + 1) % GhistBufLen;
    s.recent = {s.recent[GhistRecentWidth-2:0], b};
  endfunction

  static function void take_path(ref hist_state_t s, input longint unsigned b);
    s.path = {s.path[PathHistWidth-2:0], 1'b0} ^ PathHistWidth'(b >> 1);
  endfunction

  function void push(ref hist_state_t s, input longint unsigned addr);
    if (s.depth == RasEntries) ras_overflows++;
    s.depth = s.depth < RasEntries ? s.depth + 1 : RasEntries;
    s.top = addr & 64'hFFFF_FFFF_FFFF;
    s.top_known = 1;
  endfunction

  static function void pop(ref hist_state_t s);
    s.depth = s.depth > 0 ? s.depth - 1 : 0;
    s.top_known = 0;
  endfunction

  // state after a block runs as predicted
  function hist_state_t after_block(pred_trace_t t);
    hist_state_t s;
    s = state_of(t);
    for (int i = 0; i < NumSlots; i++) begin
      br_slot_t slot;
      bit is_taken;
      slot = t.slots[i];
      if (!slot.valid) continue;
      is_taken = t.taken && int'(t.taken_slot) == i;
      if (slot.br_type == BrCond) shift(s, is_taken);
      if (is_taken) begin
        longint unsigned b;
        b = longint'(t.start) + 2 * longint'(slot.offset);
        take_path(s, b);
        if (slot.br_type == BrCall || slot.br_type == BrIndCall) push(s, b + (slot.rvc ? 2 : 4));
        else if (slot.br_type == BrRet) pop(s);
        break;
      end
    end
    return s;
  endfunction

  function string compare(hist_state_t got, hist_state_t exp);
    string text;
    text = "";
    if (got.ptr != exp.ptr)
      text = {text, $sformatf(" ghist_ptr %0d, expected %0d", got.ptr, exp.ptr)};
    if (got.recent != exp.recent)
      text = {text, $sformatf(" ghist_recent %h, expected %h", got.recent, exp.recent)};
    if (got.path != exp.path) text = {text, $sformatf(" path %h, expected %h", got.path, exp.path)};
    if (got.depth != exp.depth)
      text = {text, $sformatf(" ras_depth %0d, expected %0d", got.depth, exp.depth)};
    if (exp.top_known && exp.depth > 0 && got.top != exp.top)
      text = {text, $sformatf(" ras_top %h, expected %h", got.top, exp.top)};
    return text;
  endfunction

  // called after the redirect cycle has been sampled
  function void on_redirect(redirect_t rd);
    pred_trace_t p;
    hist_state_t s;
    longint unsigned b;
    expect_restart = 0;
    if (!have[key(rd.ptr)]) return;
    p = records[key(rd.ptr)];
    s = state_of(p);
    restart_stack = stacks[key(rd.ptr)];
    cut_after(key(rd.ptr));
    if (live.size() > 0 && live[$].key == key(rd.ptr)) live[$].pushed = 0;
    for (int i = 0; i < NumSlots; i++) begin
      if (p.slots[i].valid && p.slots[i].br_type == BrCond && p.slots[i].offset < rd.offset)
        shift(s, 1'b0);
    end
    if (rd.br_type == BrCond) shift(s, rd.taken);
    b = longint'(p.start) + 2 * longint'(rd.offset);
    if (rd.taken && rd.br_type != BrNone) take_path(s, b);
    if (rd.br_type == BrCall || rd.br_type == BrIndCall) begin
      push(s, b + (rd.rvc ? 2 : 4));
      // A restart that pushes into a full store drops its oldest entry, and
      // only the youngest dropped entry is kept, so deeper tops are not known.
      if (live_pushes() >= RasSpecEntries - 2) forget_below_top(restart_stack);
      model_push(restart_stack, b + (rd.rvc ? 2 : 4), 1);
      if (live.size() > 0 && live[$].key == key(rd.ptr)) live[$].pushed = 1;
    end else if (rd.br_type == BrRet) begin
      pop(s);
      model_pop(restart_stack);
    end
    expected = s;
    expect_restart = 1;
    restart_text = $sformatf(
        "redirect to entry %0d.%0d offset %0d type %s taken %0d",
        rd.ptr.wrap,
        rd.ptr.idx,
        rd.offset,
        rd.br_type.name(),
        rd.taken
    );
  endfunction

  function void sample ();
    pred_trace_t t;
    hist_state_t got;
    ras_model_t stack;
    string text;
    if (vif.commit_valid) on_commit(vif.commit.ptr);
    if (!vif.trace_valid) return;
    t   = vif.trace;
    got = state_of(t);
    traced++;
    cov.sample_ras(got.depth);
    if (t.ptr.idx >= FtqDepth) fail($sformatf("trace pointer index %0d", t.ptr.idx));
    check_shape(t);

    stack = unknown_stack(int'(t.ras_depth));
    if (expect_restart) begin
      expect_restart = 0;
      restarts_checked++;
      text = compare(got, expected);
      if (text != "") fail({"first block after ", restart_text, ":", text});
      stack = restart_stack;
    end else if (have[key(ftq_dec(t.ptr))]) begin
      pred_trace_t q;
      hist_state_t s;
      q = records[key(ftq_dec(t.ptr))];
      s = after_block(q);
      chain_checked++;
      text  = compare(got, s);
      stack = stack_after(stacks[key(ftq_dec(t.ptr))], q);
      if (text != "") begin
        int cond_slots, delta;
        // an early redirect of the predecessor cuts it short; anything more is wrong
        chain_breaks++;
        stack = stacks[key(ftq_dec(t.ptr))];
        if (int'(t.ras_depth) > stack.size || t.ras_depth == RasEntries) begin
          if (live_pushes() >= RasSpecEntries - 2) forget_below_top(stack);
          model_push(stack, 0, 0);
        end else if (int'(t.ras_depth) < stack.size) begin
          model_pop(stack);
        end
        if (live.size() > 0 && live[$].key == key(ftq_dec(t.ptr)))
          live[$].pushed = int'(t.ras_depth) > int'(q.ras_depth);
        cond_slots = 0;
        for (int i = 0; i < NumSlots; i++)
        if (q.slots[i].valid && q.slots[i].br_type == BrCond) cond_slots++;
        delta = (got.ptr - int'(q.ghist_ptr) + GhistBufLen) % GhistBufLen;
        if (delta > cond_slots || got.depth > int'(q.ras_depth) + 1 ||
            got.depth + 1 < int'(q.ras_depth))
          fail($sformatf(
               "block %0d.%0d at %h after block at %h:%s",
               t.ptr.wrap,
               t.ptr.idx,
               t.start,
               q.start,
               text
               ));
      end
    end

    // the return stack before this block
    if (stack.size != int'(t.ras_depth)) stack = unknown_stack(int'(t.ras_depth));
    check_top(t, stack);
    stacks[key(t.ptr)] = stack;
    foreach (live[i]) begin
      if (live[i].key == key(t.ptr)) begin
        while (live.size() > i) void'(live.pop_back());
        break;
      end
    end
    live.push_back('{key: key(t.ptr), pushed: block_pushes(t)});

    records[key(t.ptr)] = t;
    have[key(t.ptr)] = 1;
  endfunction

endclass
