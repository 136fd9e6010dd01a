// History and return-stack checks on the trace port
class cu_trace_checker;

  typedef struct {
    int ptr;
    logic [GhistRecentWidth-1:0] recent;
    logic [PathHistWidth-1:0] path;
    int depth;
    longint unsigned top;
    bit top_known;
  } hist_state_t;

  virtual cu_tb_if vif;
  cu_coverage cov;

  pred_trace_t records[128];
  bit have[128];

  bit expect_restart;
  hist_state_t expected;
  string restart_text;

  int errors;
  int traced;
  int restarts_checked;
  int chain_checked;
  int chain_breaks;
  int ras_overflows;

  function new(virtual cu_tb_if vif, cu_coverage cov);
    this.vif = vif;
    this.cov = cov;
    reset();
  endfunction

  function void reset();
    foreach (have[i]) have[i] = 0;
    expect_restart = 0;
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
    for (int i = 0; i < NumSlots; i++) begin
      if (p.slots[i].valid && p.slots[i].br_type == BrCond && p.slots[i].offset < rd.offset)
        shift(s, 1'b0);
    end
    if (rd.br_type == BrCond) shift(s, rd.taken);
    b = longint'(p.start) + 2 * longint'(rd.offset);
    if (rd.taken && rd.br_type != BrNone) take_path(s, b);
    if (rd.br_type == BrCall || rd.br_type == BrIndCall) push(s, b + (rd.rvc ? 2 : 4));
    else if (rd.br_type == BrRet) pop(s);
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
    string text;
    if (!vif.trace_valid) return;
    t   = vif.trace;
    got = state_of(t);
    traced++;
    cov.sample_ras(got.depth);
    if (t.ptr.idx >= FtqDepth) fail($sformatf("trace pointer index %0d", t.ptr.idx));
    if (t.len == 0 || t.len > BlockParcels) fail($sformatf("trace block length %0d", t.len));

    if (expect_restart) begin
      expect_restart = 0;
      restarts_checked++;
      text = compare(got, expected);
      if (text != "") fail({"first block after ", restart_text, ":", text});
    end else if (have[key(ftq_dec(t.ptr))]) begin
      pred_trace_t q;
      hist_state_t s;
      q = records[key(ftq_dec(t.ptr))];
      s = after_block(q);
      chain_checked++;
      text = compare(got, s);
      if (text != "") begin
        int cond_slots, delta;
        // an early redirect of the predecessor cuts it short; anything more is wrong
        chain_breaks++;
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
    records[key(t.ptr)] = t;
    have[key(t.ptr)] = 1;
  endfunction

endclass
