// Line request rules seen at the AXI, invalidation and delivery ports:
// redundant reads, prefetch behind a demand miss, refetch after fence.i and
// the fill that served each delivered block
class cu_line_checker;

  typedef struct {
    longint unsigned line;
    bit had_error;
    bit stale;
    // requests to the line's set since this one, and others open at its AR
    longint set_epoch;
    bit set_shared;
  } open_t;

  // a line filled without error or invalidation, known to be resident while
  // its set has seen no other request
  typedef struct {
    longint set_epoch;
    longint filled_at;
  } filled_t;

  // One line response. It is stale when an invalidation of its line came
  // between its AR and its last beat, both cycles included, and is then
  // never installed. Otherwise the line is valid from the last beat up to the
  // next invalidation.
  typedef struct {
    int id;
    longint unsigned line;
    longint requested;
    longint returned;
    longint inval_at;
    bit error;
    // the one block a stale fill serves
    bit served;
    int served_ftq;
    longint unsigned served_pc;
    longint served_at;
  } fill_t;

  typedef struct {
    longint at;
    longint unsigned first_line;
    longint unsigned last_line;
  } traced_t;

  // blocks traced this many cycles before a miss returns are exempt
  localparam int PrefetchLag = 8;
  // lines past the demand line that must be requested before it returns
  localparam int BehindLines = 8;
  // A complete line may wait this long in its MSHR before it is written, so
  // a line of the same set that returned this recently may still be
  // installed after a new one.
  localparam longint FillWindow = 32;
  // An invalidation or fence.i also makes stale an MSHR whose AR has not gone
  // out yet, so a request this soon after one is not trusted to install.
  localparam longint UnsentWindow = 200;

  virtual cu_tb_if vif;
  cu_tb_cfg cfg;

  open_t open_by_id[int];
  longint set_epoch[IcacheSets];
  int set_open[IcacheSets];
  longint set_last_beat[IcacheSets];
  filled_t filled[longint unsigned];

  // fence.i and reset epochs, and the epoch of each line's last request
  longint fence_epoch;
  longint fence_at;
  int requests_since_fence;
  longint inval_at[longint unsigned];
  longint requested_epoch[longint unsigned];

  // fills since the last fence.i or reset, open ones by id, returned ones
  // per line in order
  fill_t open_fills[int];
  fill_t fills[longint unsigned][$];
  bit fence_next;

  // the current block of each FTQ entry: its trace, the trace before it and
  // its first delivery
  longint block_traced[int];
  longint block_entered[int];
  longint last_trace;
  longint block_first[int];
  longint block_first_of[int];
  // block and line already matched, with the block's trace cycle
  longint matched[longint unsigned];

  // prefetch behind the first demand miss after reset
  bit behind_active;
  bit behind_seen;
  int behind_id;
  longint unsigned behind_line;
  traced_t traced[$];
  bit requested_since_reset[longint unsigned];

  // +line_debug=<address> prints every event of that line's set
  longint unsigned debug_line;
  bit debug;

  longint now;
  int errors;
  int rereads_checked;
  int refetch_checked;
  int blocks_matched;
  int stale_served;
  int behind_checked;
  // blocks that only a read before the cycle ahead of their own trace record
  // explains, as for a call held in P3 at a full return stack
  int read_early;
  int read_early_uc;
  int expect_early_uc;

  function new(virtual cu_tb_if vif, cu_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    fence_epoch = 0;
    debug = $value$plusargs("line_debug=%h", debug_line);
    if (!$value$plusargs("expect_early_uc=%d", expect_early_uc)) expect_early_uc = 0;
    debug_line = debug_line >> 6;
    reset();
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR %0t lines: %s", $time, msg);
  endfunction

  function void reset();
    open_by_id.delete();
    foreach (set_epoch[i]) begin
      set_epoch[i] = 0;
      set_open[i] = 0;
      set_last_beat[i] = -FillWindow - 1;
    end
    filled.delete();
    fence_epoch++;
    fence_at = -UnsentWindow - 1;
    requests_since_fence = NumMshrs;
    inval_at.delete();
    open_fills.delete();
    fills.delete();
    fence_next = 0;
    block_traced.delete();
    block_entered.delete();
    last_trace = now;
    block_first.delete();
    block_first_of.delete();
    matched.delete();
    behind_active = cfg.check_behind_miss != 0;
    behind_seen   = 0;
    behind_line   = longint'(vif.reset_pc) >> 6;
    traced.delete();
    requested_since_reset.delete();
  endfunction

  static function int set_of(longint unsigned line);
    return int'(line % IcacheSets);
  endfunction

  // physical lines equal virtual ones only in Bare mode
  function bit bare();
    return cfg.paging_mode == 0;
  endfunction

  function void take_ar(axi_ar_t ar);
    open_t o;
    longint unsigned line;
    int set;
    line = longint'(ar.addr) >> 6;
    set  = set_of(line);
    if (debug && set == set_of(debug_line))
      $display("lines: cycle %0d AR id %0d line %h", now, ar.id, line << 6);
    rereads_checked++;
    if (filled.exists(line) && filled[line].set_epoch == set_epoch[set])
      fail($sformatf(
           "line %h requested again while resident (filled at cycle %0d, no other request to set %0d since)",
           line << 6,
           filled[line].filled_at,
           set
           ));
    filled.delete(line);
    set_epoch[set]++;
    o.line = line;
    o.had_error = 0;
    o.stale = now - fence_at <= UnsentWindow || requests_since_fence < NumMshrs ||
        (inval_at.exists(line) && now - inval_at[line] <= UnsentWindow);
    requests_since_fence++;
    o.set_epoch  = set_epoch[set];
    o.set_shared = set_open[set] > 0 || now - set_last_beat[set] <= FillWindow;
    foreach (open_by_id[id]) begin
      if (set_of(open_by_id[id].line) == set) open_by_id[id].set_shared = 1;
    end
    set_open[set]++;
    open_by_id[int'(ar.id)] = o;
    requested_epoch[line] = fence_epoch;
    requested_since_reset[line] = 1;
    open_fills[int'(ar.id)] = '{
        id: int'(ar.id),
        line: line,
        requested: now,
        returned: -1,
        inval_at: -1,
        error: 0,
        served: 0,
        served_ftq: 0,
        served_pc: 0,
        served_at: -1
    };
    if (behind_active && !behind_seen && line == behind_line) begin
      behind_seen = 1;
      behind_id   = int'(ar.id);
    end
  endfunction

  function void take_beat(axi_r_t r);
    open_t o;
    int id;
    id = int'(r.id);
    if (open_fills.exists(id)) begin
      if (r.resp != AxiRespOkay) open_fills[id].error = 1;
      if (r.last) begin
        open_fills[id].returned = now;
        fills[open_fills[id].line].push_back(open_fills[id]);
        open_fills.delete(id);
      end
    end
    if (!open_by_id.exists(id)) return;
    if (r.resp != AxiRespOkay) open_by_id[id].had_error = 1;
    if (!r.last) return;
    o = open_by_id[id];
    open_by_id.delete(id);
    if (debug && set_of(o.line) == set_of(debug_line))
      $display(
          "lines: cycle %0d last beat id %0d line %h error %0d stale %0d shared %0d",
          now,
          id,
          o.line << 6,
          o.had_error,
          o.stale,
          o.set_shared
      );
    set_open[set_of(o.line)]--;
    set_last_beat[set_of(o.line)] = now;
    if (!o.had_error && !o.stale && !o.set_shared && set_epoch[set_of(o.line)] == o.set_epoch)
      filled[o.line] = '{set_epoch: o.set_epoch, filled_at: now};
    if (behind_active && behind_seen && id == behind_id) check_behind(o.line);
  endfunction

  function void take_inval(longint unsigned line);
    if (debug && line == debug_line) $display("lines: cycle %0d invalidation", now);
    filled.delete(line);
    inval_at[line] = now;
    foreach (open_by_id[id]) begin
      if (open_by_id[id].line == line) open_by_id[id].stale = 1;
    end

    // the first invalidation after each request ends that fill's life
    foreach (open_fills[id]) begin
      if (open_fills[id].line == line && open_fills[id].inval_at < 0) open_fills[id].inval_at = now;
    end
    if (fills.exists(line)) begin
      for (int i = fills[line].size() - 1; i >= 0; i--) begin
        if (fills[line][i].inval_at >= 0) break;
        fills[line][i].inval_at = now;
      end
    end
  endfunction

  function void fence_i();
    if (debug) $display("lines: cycle %0d fence.i", now);
    filled.delete();
    foreach (open_by_id[id]) open_by_id[id].stale = 1;
    fence_epoch++;
    fence_at = now;
    requests_since_fence = 0;
    fence_next = 1;
  endfunction

  // The fence acts at the end of the cycle after its redirect, and a
  // request outstanding then serves no block, an AR of that cycle included.
  function void fence_fills();
    fence_next = 0;
    open_fills.delete();
    fills.delete();
  endfunction

  // Lines of blocks traced well before the demand miss returned must already
  // be on their way, up to the share of MSHRs a prefetch may take.
  function void check_behind(longint unsigned line);
    longint unsigned wanted[$];
    int missing;
    behind_active = 0;
    foreach (traced[i]) begin
      if (traced[i].at > now - PrefetchLag) break;
      for (longint unsigned l = traced[i].first_line; l <= traced[i].last_line; l++) begin
        if (l != line && wanted.size() < BehindLines && !(l inside {wanted})) wanted.push_back(l);
      end
    end
    missing = 0;
    foreach (wanted[i]) begin
      if (!requested_since_reset.exists(wanted[i])) begin
        missing++;
        fail($sformatf(
             "line %h of a block queued behind the miss on %h not requested before that miss returned",
             wanted[i] << 6,
             line << 6
             ));
      end
    end
    $display("behind a miss: %0d lines of younger blocks checked at cycle %0d, %0d missing",
             wanted.size(), now, missing);
    if (wanted.size() >= 2) behind_checked++;
  endfunction

  // every delivered line was requested since the last reset or fence.i, and
  // came from a fill that could serve its block
  function void take_uop(uop_t u);
    longint unsigned first, last;
    int ptr;
    if (u.uclass == UcFault || !bare()) return;
    ptr = int'(u.ftq);
    if (!block_traced.exists(ptr)) begin
      fail($sformatf("micro-op at %h of FTQ entry %0d delivered without a trace record", u.pc, ptr
           ));
      return;
    end
    if (!block_first_of.exists(ptr) || block_first_of[ptr] != block_traced[ptr]) begin
      block_first[ptr] = now;
      block_first_of[ptr] = block_traced[ptr];
    end
    first = longint'(u.pc[47:0]) >> 6;
    last  = (longint'(u.pc[47:0]) + (u.rvc ? 1 : 3)) >> 6;
    for (longint unsigned l = first; l <= last; l++) begin
      refetch_checked++;
      if (!requested_epoch.exists(l) || requested_epoch[l] != fence_epoch)
        fail($sformatf(
             "micro-op at %h delivered from line %h, not requested since the last fence.i or reset",
             u.pc,
             l << 6
             ));
      match_block(ptr, l, u);
    end
  endfunction

  // Search the fills of a line, newest first, for one that serves a block read
  // or steered no earlier than the given cycle. An installed fill serves
  // reads up to the next invalidation of its line and micro-op cache hits
  // steered before it. A stale fill serves one slow-path read made before its
  // invalidation, and the oldest free one is picked.
  function void search(longint unsigned line, longint earliest, longint delivered, bit uc,
                       output bit live, output int pick, output int taken);
    live  = 0;
    pick  = -1;
    taken = -1;
    if (!fills.exists(line)) return;
    for (int i = fills[line].size() - 1; i >= 0; i--) begin
      fill_t f;
      f = fills[line][i];
      if (f.returned >= delivered) continue;
      // invalidations only move forward along the list
      if (f.inval_at >= 0 && f.inval_at < earliest) break;
      if (f.error) continue;
      if (f.inval_at < 0 || f.inval_at > f.returned) begin
        if (f.inval_at < 0 || earliest <= f.inval_at || !uc) begin
          live = 1;
          return;
        end
      end else if (!uc && earliest < f.inval_at) begin
        if (!f.served) pick = i;
        else taken = i;
      end
    end
  endfunction

  // Match a block to a fill of one of its lines. The block's cache read, or
  // its steer for a micro-op cache hit, comes no earlier than the trace record
  // before its own and before its first delivery. Blocks come in order of
  // delivery, so taking the oldest free stale fill finds a match whenever one
  // exists.
  function void match_block(int ptr, longint unsigned line, uop_t u);
    longint unsigned key;
    longint delivered;
    bit uc;
    bit live;
    int pick;
    int taken;
    bit live_late;
    int pick_late;
    int taken_late;
    uc  = u.from_uc;
    key = (line << 8) | longint'(ptr << 1) | longint'(uc);
    if (matched.exists(key) && matched[key] == block_traced[ptr]) return;
    matched[key] = block_traced[ptr];
    blocks_matched++;
    delivered = block_first[ptr];
    search(line, block_entered[ptr], delivered, uc, live, pick, taken);

    // a block that a read in the cycle before its own trace could not explain
    if (live || pick >= 0) begin
      search(line, block_traced[ptr] - 1, delivered, uc, live_late, pick_late, taken_late);
      if (!live_late && pick_late < 0) begin
        read_early++;
        if (uc) read_early_uc++;
      end
    end

    if (debug && line == debug_line)
      $display(
          "lines: cycle %0d FTQ entry %0d pc %h traced %0d first delivered %0d from_uc %0d: %s",
          now,
          ptr,
          u.pc,
          block_traced[ptr],
          delivered,
          uc,
          live ? "installed fill" : pick >= 0 ? $sformatf(
              "stale fill id %0d", fills[line][pick].id
          ) : "no fill"
      );
    if (live) return;

    if (pick >= 0) begin
      fills[line][pick].served = 1;
      fills[line][pick].served_ftq = ptr;
      fills[line][pick].served_pc = u.pc;
      fills[line][pick].served_at = now;
      stale_served++;
      return;
    end

    if (taken >= 0) begin
      fill_t f;
      f = fills[line][taken];
      fail($sformatf(
           "line %h: stale fill id %0d (AR at cycle %0d, invalidated at %0d, last beat at %0d) served FTQ entry %0d (pc %h) at cycle %0d and now FTQ entry %0d (pc %h, traced at %0d)",
           line << 6,
           f.id,
           f.requested,
           f.inval_at,
           f.returned,
           f.served_ftq,
           f.served_pc,
           f.served_at,
           ptr,
           u.pc,
           block_traced[ptr]
           ));
    end else begin
      fail($sformatf(
           "line %h: FTQ entry %0d (pc %h, traced at cycle %0d, first delivered at %0d, from_uc %0d) has no fill that could serve it (last invalidation at %0d)",
           line << 6,
           ptr,
           u.pc,
           block_traced[ptr],
           delivered,
           uc,
           inval_at.exists(
               line
           ) ? inval_at[line] : -1
           ));
    end
  endfunction

  function void sample ();
    if (vif.deliver_ready) begin
      for (int lane = 0; lane < DeliverWidth; lane++) begin
        if (!vif.deliver_valid[lane]) break;
        take_uop(vif.deliver_uop[lane]);
      end
    end
    // P2 hands a block to the FTQ only in a cycle in which P3 is free or
    // finishing, so the block enters no earlier than the trace before its own.
    // P3 then holds a call at a full return stack for any number of cycles,
    // while the block may already be read.
    if (vif.trace_valid) begin
      block_traced[int'(vif.trace.ptr)] = now;
      block_entered[int'(vif.trace.ptr)] = last_trace;
      last_trace = now;
      if (debug && (longint'(vif.trace.start) >> 6) == debug_line)
        $display(
            "lines: cycle %0d trace FTQ entry %0d start %h len %0d taken %0d target %h ras %0d",
            now,
            vif.trace.ptr,
            vif.trace.start,
            vif.trace.len,
            vif.trace.taken,
            vif.trace.target,
            vif.trace.ras_depth
        );
    end
    if (vif.trace_valid && behind_active) begin
      traced_t t;
      t.at = now;
      t.first_line = longint'(vif.trace.start) >> 6;
      t.last_line = (longint'(vif.trace.start) + 2 * longint'(vif.trace.len) - 1) >> 6;
      traced.push_back(t);
    end
    if (vif.arvalid && vif.arready) take_ar(vif.ar);
    if (vif.rvalid && vif.rready) take_beat(vif.r);
    if (vif.inval_valid && vif.inval_ready) take_inval(longint'(vif.inval_addr) >> 6);
    if (debug && vif.be_redirect_valid)
      $display(
          "lines: cycle %0d redirect FTQ entry %0d cause %s target %h",
          now,
          vif.be_redirect.ptr,
          vif.be_redirect.cause.name(),
          vif.be_redirect.target
      );
    if (fence_next) fence_fills();
    if (vif.be_redirect_valid && vif.be_redirect.cause == CauseFenceI) fence_i();
  endfunction

  function void report();
    $display(
        "lines: %0d requests checked against residency, %0d delivered lines checked, %0d blocks matched to a fill (%0d to a stale one), %0d misses with lines behind",
        rereads_checked, refetch_checked, blocks_matched, stale_served, behind_checked);
    $display(
        "lines: %0d blocks matched only by a read before the cycle ahead of their trace, %0d of them from the micro-op cache",
        read_early, read_early_uc);
    if (read_early_uc < expect_early_uc)
      fail($sformatf(
           "%0d micro-op cache blocks matched only by a read before the cycle ahead of their trace, expected at least %0d",
           read_early_uc,
           expect_early_uc
           ));
    if (cfg.check_behind_miss != 0 && behind_checked == 0)
      fail("no demand miss after reset had younger blocks to check");
  endfunction

endclass
