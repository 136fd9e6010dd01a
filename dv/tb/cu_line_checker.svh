// Line request rules seen at the AXI, invalidation and delivery ports:
// redundant reads, prefetch behind a demand miss, refetch after fence.i and
// the one demand a stale fill may serve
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

  // a line whose pending fill was invalidated, and the block being delivered then
  typedef struct {
    int blocks;
    ftq_ptr_t last_ftq;
    bit any;
    ftq_ptr_t exempt_ftq;
    bit exempt;
    longint at;
  } stale_t;

  typedef struct {
    longint at;
    longint unsigned first_line;
    longint unsigned last_line;
  } traced_t;

  // a block's cache read may start this many cycles before its trace
  localparam longint TraceLag = 2;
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

  stale_t stale_lines[longint unsigned];
  // cycle of the last trace of each FTQ entry
  longint traced_at[int];
  ftq_ptr_t delivering_ftq;
  bit delivering_valid;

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
  int stale_checked;
  int behind_checked;

  function new(virtual cu_tb_if vif, cu_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    fence_epoch = 0;
    debug = $value$plusargs("line_debug=%h", debug_line);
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
    stale_lines.delete();
    traced_at.delete();
    delivering_valid = 0;
    behind_active = cfg.check_behind_miss != 0;
    behind_seen = 0;
    behind_line = longint'(vif.reset_pc) >> 6;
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
    if (stale_lines.exists(line)) begin
      stale_checked++;
      stale_lines.delete(line);
    end
    if (behind_active && !behind_seen && line == behind_line) begin
      behind_seen = 1;
      behind_id   = int'(ar.id);
    end
  endfunction

  function void take_beat(axi_r_t r);
    open_t o;
    int id;
    id = int'(r.id);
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
    bit pending;
    pending = 0;
    if (debug && line == debug_line) $display("lines: cycle %0d invalidation", now);
    filled.delete(line);
    inval_at[line] = now;
    foreach (open_by_id[id]) begin
      if (open_by_id[id].line == line) begin
        open_by_id[id].stale = 1;
        pending = 1;
      end
    end
    if (pending && bare() && (cfg.inval_every_fill != 0 || cfg.inval_ahead != 0))
      stale_lines[line] = '{
          blocks: 0,
          last_ftq: '0,
          any: 0,
          exempt_ftq: delivering_ftq,
          exempt: delivering_valid,
          at: now
      };
  endfunction

  function void fence_i();
    if (debug) $display("lines: cycle %0d fence.i", now);
    filled.delete();
    foreach (open_by_id[id]) open_by_id[id].stale = 1;
    fence_epoch++;
    fence_at = now;
    requests_since_fence = 0;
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
  // a stale fill serves at most one block
  function void take_uop(uop_t u);
    longint unsigned first, last;
    if (u.uclass == UcFault || !bare()) return;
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
      // A block traced before the handshake may have read the line before it
      // and still be waiting in the queue, so only blocks traced later count.
      if (stale_lines.exists(
              l
          ) && !(stale_lines[l].exempt && u.ftq == stale_lines[l].exempt_ftq) &&
          traced_at.exists(int'(u.ftq)) && traced_at[int'(u.ftq)] > stale_lines[l].at + TraceLag) begin
        if (!stale_lines[l].any || stale_lines[l].last_ftq != u.ftq) begin
          stale_lines[l].blocks++;
          stale_lines[l].any = 1;
          stale_lines[l].last_ftq = u.ftq;
        end
        if (stale_lines[l].blocks > 1)
          fail($sformatf(
               "line %h served a second block (pc %h) after its pending fill was invalidated",
               l << 6,
               u.pc
               ));
      end
    end
  endfunction

  function void sample ();
    if (vif.deliver_ready) begin
      for (int lane = 0; lane < DeliverWidth; lane++) begin
        if (!vif.deliver_valid[lane]) break;
        take_uop(vif.deliver_uop[lane]);
      end
    end
    // blocks already under way at an invalidation are not counted
    if (vif.deliver_ready && vif.deliver_valid != 0) begin
      delivering_ftq   = vif.deliver_uop[$countones(vif.deliver_valid)-1].ftq;
      delivering_valid = 1;
    end
    if (vif.trace_valid) traced_at[int'(vif.trace.ptr)] = now;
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
    if (vif.be_redirect_valid && vif.be_redirect.cause == CauseFenceI) fence_i();
  endfunction

  function void report();
    $display(
        "lines: %0d requests checked against residency, %0d delivered lines checked, %0d stale fills followed, %0d misses with lines behind",
        rereads_checked, refetch_checked, stale_checked, behind_checked);
    if (cfg.check_behind_miss != 0 && behind_checked == 0)
      fail("no demand miss after reset had younger blocks to check");
  endfunction

endclass
