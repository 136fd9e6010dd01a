// Fast-path figures and checks: delivery rate, redirect latency by path,
// path-switch bubbles, micro-op cache inclusion, and their cover points
class cu_fast_monitor;

  // An eviction we infer from the fills of a set takes effect at the install,
  // which follows the last beat by up to six cycles (selection, then at most
  // four refusals by fetch) when no other fill waits.
  localparam int InstallWait = 6;
  // a switch this close to an L2 request may be waiting on a miss
  localparam int MissGuard = 16;
  // Installs of this many other lines into a set evict a line that the
  // instruction cache has not read since. This holds for the tree order only
  // when nothing else of the set is read between the installs, so tests turn
  // it on with +uc_evict_known=1 where a sweep guarantees that.
  localparam int EvictFills = 2 * IcacheWays;

  typedef struct {
    ftq_ptr_t ftq;
    longint unsigned start;
    bit from_uc;
    bit mixed;
    int uops;
    longint last_cycle;
  } block_seen_t;

  typedef struct {
    ftq_ptr_t ptr;
    bit overflow;
  } traced_t;

  // a line that left the instruction cache with both windows cached
  typedef struct {
    bit [1:0] waiting;
    longint   cycle;
    // the back end held micro-op cache hits of the line at the kill
    bit       stalled;
  } kill_t;

  virtual cu_tb_if vif;
  cu_tb_cfg cfg;
  cu_backend backend;
  cu_commit_log log;
  cu_csr_agent csr;
  bit uop_cache_built;

  // knobs
  string kernel;
  int rate_from;
  int rate_to;
  real rate_min;
  int latency_from;
  int switch_from;
  int resident_from;
  int resident_to;
  int inclusion;
  int evict_known;
  int mpki_from;
  int mpki_to;
  real mpki_max;
  bit mpki_bound;
  int mpki_info;
  longint unsigned uc_block_pc;
  int uc_block_uops;
  int expect_uc_blocks;
  int expect_switch_redirect;
  int expect_fencei_in_flight;
  int expect_kill_both;
  int expect_wrong_overflow;
  int no_false_taken;
  int expect_fast_early_end;
  int expect_overrides;
  int expect_override_stall;
  int expect_kill_stalled;
  int expect_fencei_stalled;
  int expect_uc_replaced;
  int expect_ftq_full;
  int expect_ftq_from_empty;
  int expect_continuity;
  int expect_install_held;

  longint now;
  int errors;

  // delivery rate window
  longint rate_start_cycle;
  longint rate_end_cycle;
  longint uops_correct;
  longint uops_fast;
  longint rate_start_uops;
  longint rate_start_fast;
  longint rate_end_uops;
  longint rate_end_fast;

  // redirect latency
  bit first_pending;
  longint redirect_cycle;
  bit redirect_counts;
  bit target_resident;
  int uc_latencies[$];
  int ic_latencies[$];

  // blocks and switches
  bit have_block;
  block_seen_t block;
  bit redirect_since;
  int idle_since;
  longint last_ar_cycle;
  int switch_bubbles[2][$];
  int switches_near_miss;
  int switches_apart;
  // cycle in which each FTQ entry was last traced at P3, and the trace before it
  longint traced_at[128];
  longint entered_at[128];
  longint last_trace_at;
  int switches_seen;
  int uc_blocks_matched;
  int fast_blocks;
  int slow_blocks;
  bit last_delivered_uc;
  bit have_last_delivered;
  bit switch_this_cycle;
  bit switch_last_cycle;
  int switch_redirects;
  bit fast_this_cycle;
  bit fast_last_cycle;
  int fencei_in_flight;
  int resident_checked;
  int fast_early_ends;
  int resident_slow;
  string resident_first;
  int switch_over;
  string switch_first;

  // inclusion: line fills, kills and the redirects after them
  longint fill_at[longint unsigned];
  longint gone_at[longint unsigned];
  // first cycle in which a micro-op cache read must miss the line
  longint killed_at[longint unsigned];
  longint fence_cycle;
  longint last_redirect;
  longint unsigned ar_line[NumMshrs];
  bit ar_stale[NumMshrs];
  bit ar_error[NumMshrs];
  // lines of each set and the fills of other lines since each was last read
  longint unsigned set_lines[int][$];
  int fills_since_read[longint unsigned];
  int evictions_known;
  int kill_checks;
  // windows of each line delivered from the micro-op cache since the line came in
  bit [1:0] cached_windows[longint unsigned];
  kill_t kills[longint unsigned];
  int kill_both;
  int kill_hits;
  int kill_stalled;
  int fencei_stalled;
  int install_held;
  // cycle in which each block start was last delivered whole from the micro-op cache
  longint uc_start_at[longint unsigned];
  int uc_replaced;

  // inclusion probe: a kill the design never saw, on a line it keeps hitting
  int probe;
  bit probe_armed;
  longint unsigned probe_line;
  longint probe_at;
  int probe_caught;
  int probe_passed;
  int expect_probe_caught;

  // steer stage estimates from the trace and commit ports
  bit have_trace;
  ftq_ptr_t trace_ptr;
  longint trace_cycle;
  bit trace_candidate;
  bit redirect_since_trace;
  bit held_prev;
  longint unsigned start_of[128];
  bit override_pending[128];
  int override_stall;
  bit have_commit;
  ftq_ptr_t commit_ptr;
  longint trained_by;
  int ftq_full;
  int ftq_from_empty;
  int continuity;

  // wrong-path return-stack overflow, from the trace port
  traced_t traced[$];
  int wrong_overflows;

  // direction accuracy window
  longint mpki_start_insns;
  longint mpki_start_miss;
  longint mpki_end_insns;
  longint mpki_end_miss;
  bit mpki_started;
  // redirect targets inside the accuracy window, for +redirect_targets=1
  int target_count[longint unsigned];
  bit mpki_ended;

  function new(virtual cu_tb_if vif, cu_tb_cfg cfg, cu_backend backend, cu_commit_log log,
               bit uop_cache_built);
    this.vif = vif;
    this.cfg = cfg;
    this.backend = backend;
    this.log = log;
    this.uop_cache_built = uop_cache_built;
    kernel = "";
    void'($value$plusargs("kernel=%s", kernel));
    rate_from = get("rate_from", 0);
    rate_to   = get("rate_to", 0);
    rate_min  = 6.0;
    if ($value$plusargs("rate_min=%f", rate_min)) begin
    end
    latency_from = get("uc_latency_from", 0);
    switch_from = get("switch_from", 0);
    resident_from = get("resident_from", 0);
    resident_to = get("resident_to", 0);
    inclusion = get("uc_inclusion", 0);
    evict_known = get("uc_evict_known", 0);
    mpki_from = get("mpki_from", 0);
    mpki_to = get("mpki_to", 0);
    mpki_bound = $value$plusargs("mpki_max=%f", mpki_max);
    mpki_info = get("mpki_info", 0);
    uc_block_pc = 0;
    if ($value$plusargs("uc_block_pc=%h", uc_block_pc)) begin
    end
    uc_block_uops = get("uc_block_uops", 0);
    expect_uc_blocks = get("expect_uc_blocks", 0);
    expect_switch_redirect = get("expect_switch_redirect", 0);
    expect_fencei_in_flight = get("expect_fencei_in_flight", 0);
    expect_kill_both = get("expect_kill_both", 0);
    expect_wrong_overflow = get("expect_wrong_overflow", 0);
    no_false_taken = get("no_false_taken", 0);
    expect_fast_early_end = get("expect_fast_early_end", 0);
    expect_overrides = get("expect_overrides", 0);
    expect_override_stall = get("expect_override_stall", 0);
    expect_kill_stalled = get("expect_kill_stalled", 0);
    expect_fencei_stalled = get("expect_fencei_stalled", 0);
    expect_uc_replaced = get("expect_uc_replaced", 0);
    expect_ftq_full = get("expect_ftq_full", 0);
    expect_ftq_from_empty = get("expect_ftq_from_empty", 0);
    expect_continuity = get("expect_continuity", 0);
    expect_install_held = get("expect_install_held", 0);
    probe = get("uc_inclusion_probe", 0);
    expect_probe_caught = get("expect_probe_caught", 0);
    if (cfg.paging_mode != 0) inclusion = 0;
    reset();
  endfunction

  static function int get(string name, int value);
    int v;
    if ($value$plusargs({name, "=%d"}, v)) return v;
    return value;
  endfunction

  function void reset();
    rate_start_cycle = -1;
    rate_end_cycle = -1;
    uops_correct = 0;
    uops_fast = 0;
    first_pending = 0;
    have_block = 0;
    redirect_since = 0;
    idle_since = 0;
    last_ar_cycle = -1000;
    have_last_delivered = 0;
    switch_this_cycle = 0;
    fast_this_cycle = 0;
    fast_blocks = 0;
    switches_seen = 0;
    fill_at.delete();
    gone_at.delete();
    set_lines.delete();
    fills_since_read.delete();
    killed_at.delete();
    cached_windows.delete();
    kills.delete();
    probe_armed   = 0;
    fence_cycle   = -1;
    last_redirect = -1;
    foreach (ar_stale[i]) ar_stale[i] = 0;
    traced.delete();
    last_trace_at = now;
    mpki_started = 0;
    mpki_ended = 0;
    uc_start_at.delete();
    have_trace = 0;
    trace_candidate = 0;
    redirect_since_trace = 0;
    held_prev = 0;
    foreach (override_pending[i]) override_pending[i] = 0;
    foreach (start_of[i]) start_of[i] = '1;
    have_commit = 0;
    trained_by  = -1;
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR fast: cycle %0d log position %0d: %s", now, backend.pos, msg);
  endfunction

  // -------------------------------------------------------------------------
  // Inclusion of the micro-op cache in the instruction cache
  // -------------------------------------------------------------------------
  function bit line_present(longint unsigned line);
    if (!fill_at.exists(line) || fill_at[line] <= fence_cycle) return 0;
    return !gone_at.exists(line) || fill_at[line] > gone_at[line];
  endfunction

  // A block enters the FTQ no earlier than the trace record before its own and
  // is steered no earlier, so a block whose previous record came after a kill
  // read the arrays after it. Its own record says less, because P3 holds a
  // call at a full return stack while the block may already wait in F1. A
  // block that entered before the kill may then wait behind older blocks for
  // any number of cycles. A back-end redirect after the kill flushes every
  // block read before it.
  function bit read_after(longint since, uop_t u);
    return (last_redirect >= since && now > last_redirect) ||
        entered_at[backend.trace.key(u.ftq)] > since;
  endfunction

  function longint kill_cycle(longint unsigned line);
    if (killed_at.exists(line) && killed_at[line] > fence_cycle) return killed_at[line];
    return fence_cycle;
  endfunction

  // true when this micro-op was read from a line that had gone
  function bit line_armed(longint unsigned line, uop_t u);
    if (line_present(line)) return 0;
    return read_after(kill_cycle(line), u);
  endfunction

  // the back end holds delivery with a micro-op cache hit of the line waiting
  function bit hits_held(longint unsigned line);
    if (vif.deliver_ready) return 0;
    for (int lane = 0; lane < DeliverWidth; lane++) begin
      if (!vif.deliver_valid[lane]) break;
      if (vif.deliver_uop[lane].from_uc && (longint'(vif.deliver_uop[lane].pc[47:0]) >> 6) == line)
        return 1;
    end
    return 0;
  endfunction

  // the same for another line of the instruction cache set, which an install may evict
  function bit set_hits_held(longint unsigned line);
    longint unsigned other;
    if (vif.deliver_ready) return 0;
    for (int lane = 0; lane < DeliverWidth; lane++) begin
      if (!vif.deliver_valid[lane]) break;
      other = longint'(vif.deliver_uop[lane].pc[47:0]) >> 6;
      if (vif.deliver_uop[lane].from_uc && other != line && other % IcacheSets == line % IcacheSets)
        return 1;
    end
    return 0;
  endfunction

  // An invalidation or a known eviction is a kill, which the windows of the
  // line must follow. A request only proves that the line had gone.
  function void line_gone(longint unsigned line, bit kill, longint effective);
    if (kill && line_present(
            line
        ) && !kills.exists(
            line
        ) && cached_windows.exists(
            line
        ) && cached_windows[line] == 2'b11) begin
      kills[line].waiting = 2'b11;
      kills[line].cycle   = effective;
      kills[line].stalled = hits_held(line);
    end
    cached_windows.delete(line);
    gone_at[line]   = now;
    killed_at[line] = effective;
  endfunction

  function void line_read(longint unsigned line);
    int set;
    set = int'(line % IcacheSets);
    if (!fills_since_read.exists(line)) set_lines[set].push_back(line);
    fills_since_read[line] = 0;
  endfunction

  function void count_fill(longint unsigned line);
    int set;
    set = int'(line % IcacheSets);
    if (evict_known == 0 || !set_lines.exists(set)) return;
    foreach (set_lines[set][i]) begin
      longint unsigned other;
      other = set_lines[set][i];
      if (other == line || fills_since_read[other] >= EvictFills) continue;
      fills_since_read[other]++;
      if (fills_since_read[other] == EvictFills && line_present(other)) begin
        evictions_known++;
        line_gone(other, 1, now + InstallWait);
      end
    end
  endfunction

  function void sample_lines();
    if (vif.arvalid && vif.arready) begin
      // a request shows the line is not in the instruction cache, whatever evicted it
      ar_line[vif.ar.id]  = longint'(vif.ar.addr) >> 6;
      ar_stale[vif.ar.id] = 0;
      ar_error[vif.ar.id] = 0;
      line_gone(longint'(vif.ar.addr) >> 6, 0, now);
      last_ar_cycle = now;
    end
    if (vif.rvalid && vif.rready) begin
      if (vif.r.resp != AxiRespOkay) ar_error[vif.r.id] = 1;
      if (vif.r.last && !ar_stale[vif.r.id] && !ar_error[vif.r.id]) begin
        if (set_hits_held(ar_line[vif.r.id])) install_held++;
        fill_at[ar_line[vif.r.id]] = now;
        count_fill(ar_line[vif.r.id]);
        line_read(ar_line[vif.r.id]);
      end
    end
    if (vif.inval_valid && vif.inval_ready) begin
      longint unsigned line;
      int set;
      line = longint'(vif.inval_addr) >> 6;
      line_gone(line, 1, now);
      foreach (ar_line[i]) if (ar_line[i] == line) ar_stale[i] = 1;
      // a freed way takes the next install, so the counts of the set start again
      set = int'(line % IcacheSets);
      if (set_lines.exists(set))
        foreach (set_lines[set][i]) fills_since_read[set_lines[set][i]] = 0;
    end
  endfunction

  function void check_inclusion(uop_t u);
    longint unsigned pc, lines[2];
    if (u.uclass == UcFault) return;
    pc = longint'(u.pc[47:0]);
    lines[0] = pc >> 6;
    lines[1] = (pc + (u.rvc ? 1 : 3)) >> 6;
    foreach (lines[i]) begin
      if (i == 1 && lines[1] == lines[0]) break;
      if (u.from_uc && line_armed(lines[i], u))
        fail($sformatf(
             "micro-op cache hit on line %h, which left the instruction cache at cycle %0d, by a block traced at cycle %0d after a trace at %0d: %s",
             lines[i] << 6,
             kill_cycle(
                 lines[i]
             ),
             traced_at[backend.trace.key(
                 u.ftq
             )],
             entered_at[backend.trace.key(
                 u.ftq
             )],
             cu_backend::uop_text(
                 u
             )
             ));
    end
  endfunction

  // Both windows of a killed line must next come from the slow path. A hit
  // before the kill is armed was read before it and is passed over.
  function void note_windows(uop_t u, bit correct);
    longint unsigned pc, line;
    int half;
    bit armed;
    if (!correct || u.uclass == UcFault) return;
    pc   = longint'(u.pc[47:0]);
    line = pc >> 6;
    half = int'(pc[5]);
    if (kills.exists(line) && kills[line].waiting[half]) begin
      armed = read_after(kills[line].cycle, u);
      if (!u.from_uc) begin
        kill_checks++;
        kills[line].waiting[half] = 1'b0;
        if (kills[line].waiting == 2'b00) begin
          kill_both++;
          if (kills[line].stalled) kill_stalled++;
          kills.delete(line);
        end
      end else if (armed) begin
        kill_hits++;
        kills.delete(line);
      end
    end
    if (u.from_uc && line_present(line)) begin
      if (!cached_windows.exists(line)) cached_windows[line] = 2'b00;
      cached_windows[line][half] = 1'b1;
    end
  endfunction

  // Take the line of a micro-op cache hit as killed now, without telling the
  // design. Its next hit by a block read after that is what a lost kill looks
  // like, and it must arm the check.
  function void run_probe(uop_t u, bit correct);
    longint unsigned line;
    if (!u.from_uc || u.uclass == UcFault) return;
    line = longint'(u.pc[47:0]) >> 6;
    if (!probe_armed) begin
      // a wrong-path line may never be fetched again, so it would hold the probe
      if (!correct || !line_present(line)) return;
      probe_armed = 1;
      probe_line = line;
      probe_at = now;
      return;
    end
    if (line != probe_line) return;

    // a redirect since then refetches everything, which shows nothing new
    if (last_redirect >= probe_at) begin
      probe_armed = 0;
      return;
    end
    if (read_after(probe_at, u)) begin
      probe_caught++;
      probe_armed = 0;
    end else begin
      probe_passed++;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Blocks, path switches and the resident window
  // -------------------------------------------------------------------------
  function void end_block();
    if (!have_block) return;
    if (block.from_uc && !block.mixed) begin
      fast_blocks++;
      uc_start_at[block.start] = now;
    end else begin
      slow_blocks++;
    end
    if (uc_block_pc != 0 && block.start == uc_block_pc && block.from_uc && !block.mixed &&
        (uc_block_uops == 0 || block.uops == uc_block_uops))
      uc_blocks_matched++;
  endfunction

  function void take_block_uop(uop_t u);
    longint unsigned pc;
    pc = longint'(u.pc[47:0]);
    if (have_block && u.ftq == block.ftq && !redirect_since) begin
      if (u.from_uc != block.from_uc && !block.mixed) begin
        block.mixed = 1;
        fail({"one block delivered from both paths: ", cu_backend::uop_text(u)});
      end
      block.uops++;
      block.last_cycle = now;
      return;
    end

    // a block follows its predecessor with no redirect between
    if (have_block && !redirect_since && u.ftq == ftq_inc(
            block.ftq
        ) && u.from_uc != block.from_uc) begin
      switch_this_cycle = 1;
      switches_seen++;
      if (switch_from > 0 && backend.pos >= switch_from) begin
        if (now - last_ar_cycle <= MissGuard) begin
          switches_near_miss++;
        end else if (traced_at[backend.trace.key(
                u.ftq
            )] - traced_at[backend.trace.key(
                block.ftq
            )] != 1) begin
          // the blocks were not predicted in consecutive cycles, so the gap is the predictor's
          switches_apart++;
        end else begin
          switch_bubbles[int'(u.from_uc)].push_back(idle_since);
          // counted here and failed in the report, so the figure is still printed
          if (idle_since > 1) begin
            if (switch_over == 0)
              switch_first = $sformatf(
                  "%0d bubbles at the switch to the %s path at cycle %0d: %s",
                  idle_since,
                  u.from_uc ? "fast" : "slow",
                  now,
                  cu_backend::uop_text(
                      u
                  )
              );
            switch_over++;
          end
        end
      end
    end
    end_block();
    note_block_start(u);
    have_block = 1;
    redirect_since = 0;
    block.ftq = u.ftq;
    block.start = pc;
    block.from_uc = u.from_uc;
    block.mixed = 0;
    block.uops = 1;
    block.last_cycle = now;
  endfunction

  // First correct-path micro-op of a block. A start that came whole from the
  // micro-op cache and now comes from the slow path, while its line stayed in
  // the instruction cache, lost its lines to a fill.
  function void note_block_start(uop_t u);
    longint unsigned pc;
    int key;
    pc  = longint'(u.pc[47:0]);
    key = backend.trace.key(u.ftq);
    if (override_pending[key]) begin
      override_pending[key] = 0;
      if (u.from_uc) override_stall++;
    end
    if (!u.from_uc && uc_start_at.exists(pc)) begin
      if (line_present(
              pc >> 6
          ) && fill_at[pc>>6] < uc_start_at[pc] && fence_cycle < uc_start_at[pc])
        uc_replaced++;
      uc_start_at.delete(pc);
    end
  endfunction

  static function bit is_transfer(uop_t u);
    return u.uclass == UcBranch || u.uclass == UcJal || u.uclass == UcJalr;
  endfunction

  // A fast-path block that ends at an ordinary instruction before its
  // sixteenth parcel was cut short by a predicted slot that held no branch.
  function void note_early_end(uop_t u);
    int key;
    longint unsigned end_parcel;
    if (!u.from_uc || !u.block_end || u.pred_taken || is_transfer(u) || u.uclass == UcFault) return;
    key = backend.trace.key(u.ftq);
    if (!backend.trace.have[key]) return;
    end_parcel = ((longint'(u.pc[47:0]) - longint'(backend.trace.records[key].start)) &
                  64'hFFFF_FFFF_FFFF) / 2 + (u.rvc ? 1 : 2);
    if (end_parcel < BlockParcels) fast_early_ends++;
  endfunction

  function void take_uop(uop_t u, bit correct);
    if (no_false_taken != 0 && u.pred_taken && !is_transfer(u) && u.uclass != UcFault)
      fail(
          {
          "predicted taken on an instruction that is no control transfer: ", cu_backend::uop_text(u)
          });
    if (u.from_uc && !uop_cache_built)
      fail(
          {
          "micro-op marked from_uc in a build without the micro-op cache: ", cu_backend::uop_text(u)
          });
    if (inclusion != 0) check_inclusion(u);
    if (u.from_uc) fast_this_cycle = 1;
    if (have_last_delivered && u.from_uc != last_delivered_uc) switch_this_cycle = 1;
    last_delivered_uc   = u.from_uc;
    have_last_delivered = 1;
    if (inclusion != 0) begin
      note_windows(u, correct);
      // a slow-path micro-op was read from the instruction cache
      if (!u.from_uc && u.uclass != UcFault) begin
        line_read(longint'(u.pc[47:0]) >> 6);
        line_read((longint'(u.pc[47:0]) + (u.rvc ? 1 : 3)) >> 6);
      end
      if (probe != 0) run_probe(u, correct);
    end
    if (!correct) return;
    note_early_end(u);
    uops_correct++;
    if (u.from_uc) uops_fast++;
    if (resident_to > 0 && backend.pos >= resident_from && backend.pos < resident_to) begin
      resident_checked++;
      if (!u.from_uc) begin
        if (resident_slow == 0)
          resident_first = $sformatf("cycle %0d: %s", now, cu_backend::uop_text(u));
        resident_slow++;
      end
    end
    take_block_uop(u);
  endfunction

  // -------------------------------------------------------------------------
  // Trace port: pushes at a full stack, squashed later by a redirect
  // -------------------------------------------------------------------------
  function void sample_trace();
    traced_t t;
    if (!vif.trace_valid) return;
    traced_at[backend.trace.key(vif.trace.ptr)] = now;
    entered_at[backend.trace.key(vif.trace.ptr)] = last_trace_at;
    last_trace_at = now;
    t.ptr = vif.trace.ptr;
    t.overflow = 0;
    if (int'(vif.trace.ras_depth) == RasEntries)
      t.overflow = cu_trace_checker::block_pushes(vif.trace);
    traced.push_back(t);
    if (traced.size() > 2 * FtqDepth) void'(traced.pop_front());
  endfunction

  function void squash_traced(ftq_ptr_t ptr);
    for (int i = traced.size() - 1; i >= 0; i--) begin
      if (traced[i].ptr == ptr) begin
        for (int j = i + 1; j < traced.size(); j++) wrong_overflows += int'(traced[j].overflow);
        while (traced.size() > i + 1) void'(traced.pop_back());
        return;
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // Steer stage estimates from the trace and commit ports
  // -------------------------------------------------------------------------
  // position of a pointer in the wrapped order, 0 to 2 * FtqDepth - 1
  static function int ptr_pos(ftq_ptr_t p);
    return int'(p.wrap) * FtqDepth + int'(p.idx);
  endfunction

  static function int ptr_distance(ftq_ptr_t from_ptr, ftq_ptr_t to_ptr);
    return (ptr_pos(to_ptr) - ptr_pos(from_ptr) + 2 * FtqDepth) % (2 * FtqDepth);
  endfunction

  // An override costs two bubbles on the trace port, so two such gaps in a
  // row mark a block that came straight from an override and was overridden
  // itself. Entries are counted from the youngest commit, and training is
  // taken to free one entry a cycle from the cycle after the commit acts.
  function void estimate_steer();
    pred_trace_t t;
    int key, queued;
    bit consecutive;
    if (vif.trace_valid) begin
      t = vif.trace;
      key = backend.trace.key(t.ptr);
      override_pending[key] = 0;
      consecutive = have_trace && t.ptr == ftq_inc(trace_ptr) && !redirect_since_trace &&
          now - trace_cycle == 3;
      if (trace_candidate && consecutive) override_pending[backend.trace.key(trace_ptr)] = 1;
      trace_candidate = consecutive && held_prev;
      if (have_trace && !redirect_since_trace && t.ptr != ftq_inc(
              trace_ptr
          ) && ptr_distance(
              t.ptr, trace_ptr
          ) < FtqDepth && start_of[key] == longint'(t.start))
        continuity++;
      start_of[key] = longint'(t.start);
      queued = have_commit ? ptr_distance(commit_ptr, t.ptr) : ptr_pos(t.ptr) + 1;
      if (queued == FtqDepth) ftq_full++;
      if (queued == 1 && now - 1 > trained_by) ftq_from_empty++;
      have_trace = 1;
      trace_ptr = t.ptr;
      trace_cycle = now;
      redirect_since_trace = 0;
    end
    if (vif.commit_valid) begin
      int newly;
      newly = have_commit ? ptr_distance(commit_ptr, vif.commit.ptr) : ptr_pos(vif.commit.ptr) + 1;
      if (newly < FtqDepth + 1) begin
        trained_by  = (trained_by > now + 1 ? trained_by : now + 1) + newly;
        have_commit = 1;
        commit_ptr  = vif.commit.ptr;
      end
    end
    if (vif.be_redirect_valid) redirect_since_trace = 1;
    held_prev = !vif.deliver_ready && vif.deliver_valid[DeliverWidth-1];
  endfunction

  // -------------------------------------------------------------------------
  // Per cycle, after the back end has taken the lanes
  // -------------------------------------------------------------------------
  function void sample ();
    bit any;
    bit redirect;
    sample_lines();
    estimate_steer();
    sample_trace();
    switch_last_cycle = switch_this_cycle;
    fast_last_cycle = fast_this_cycle;
    switch_this_cycle = 0;
    fast_this_cycle = 0;

    any = 0;
    if (vif.deliver_ready) begin
      for (int lane = 0; lane < DeliverWidth; lane++) begin
        if (!vif.deliver_valid[lane]) break;
        any = 1;
        take_uop(vif.deliver_uop[lane], backend.lane_correct[lane]);
      end
    end

    // first micro-op after a redirect, by the path that delivered it
    if (first_pending && any && now > redirect_cycle) begin
      first_pending = 0;
      if (redirect_counts && vif.deliver_uop[0].uclass != UcFault) begin
        if (vif.deliver_uop[0].from_uc) uc_latencies.push_back(int'(now - redirect_cycle));
        else if (target_resident) ic_latencies.push_back(int'(now - redirect_cycle));
      end
    end

    if (any) idle_since = 0;
    else if (vif.deliver_ready && have_block) idle_since++;

    redirect = vif.be_redirect_valid;
    if (redirect) begin
      longint unsigned target;
      target = longint'(vif.be_redirect.target[47:0]);
      if (switch_this_cycle || switch_last_cycle) switch_redirects++;
      if (vif.be_redirect.cause == CauseFenceI) begin
        if (fast_this_cycle || fast_last_cycle) fencei_in_flight++;
        if (!vif.deliver_ready && vif.deliver_valid[0] && vif.deliver_uop[0].from_uc)
          fencei_stalled++;
        // a refetch after fence.i says nothing about the kill of one line
        cached_windows.delete();
        kills.delete();
        fence_cycle = now;
        foreach (ar_stale[i]) ar_stale[i] = 1;
      end
      last_redirect = now;
      redirect_since = 1;
      idle_since = 0;
      first_pending = !backend.done;
      redirect_cycle = now;
      redirect_counts = latency_from > 0 && backend.pos >= latency_from;
      target_resident = line_present(target >> 6);
      squash_traced(vif.be_redirect.ptr);
      if (mpki_started && !mpki_ended) begin
        if (!target_count.exists(target)) target_count[target] = 0;
        target_count[target]++;
      end
    end

    // measurement windows by log position
    if (rate_to > 0 && rate_start_cycle < 0 && backend.pos >= rate_from) begin
      rate_start_cycle = now;
      rate_start_uops  = uops_correct;
      rate_start_fast  = uops_fast;
    end
    if (rate_to > 0 && rate_end_cycle < 0 && backend.pos >= rate_to) begin
      rate_end_cycle = now;
      rate_end_uops  = uops_correct;
      rate_end_fast  = uops_fast;
    end
    if (mpki_to > 0 && !mpki_started && backend.pos >= mpki_from) begin
      mpki_started = 1;
      mpki_start_insns = backend.insns;
      mpki_start_miss = backend.mispredicts;
    end
    if (mpki_to > 0 && !mpki_ended && backend.pos >= mpki_to) begin
      mpki_ended = 1;
      mpki_end_insns = backend.insns;
      mpki_end_miss = backend.mispredicts;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Report
  // -------------------------------------------------------------------------
  static function string worst_mean(int values[$]);
    int  worst;
    real mean;
    worst = 0;
    mean  = 0;
    foreach (values[i]) begin
      if (values[i] > worst) worst = values[i];
      mean += real'(values[i]);
    end
    if (values.size() > 0) mean /= real'(values.size());
    return $sformatf("worst %0d mean %0.2f", worst, mean);
  endfunction

  static function int worst_of(int values[$]);
    int worst;
    worst = 0;
    foreach (values[i]) if (values[i] > worst) worst = values[i];
    return worst;
  endfunction

  function void report_rate();
    real rate, share;
    longint cycles;
    if (rate_start_cycle < 0 || rate_end_cycle <= rate_start_cycle) begin
      fail("uop cache delivery: no measurement window");
      return;
    end
    cycles = rate_end_cycle - rate_start_cycle;
    rate = real'(rate_end_uops - rate_start_uops) / real'(cycles);
    share = rate_end_uops > rate_start_uops ?
        100.0 * real'(rate_end_fast - rate_start_fast) / real'(rate_end_uops - rate_start_uops) : 0.0;
    $display(
        "uop cache delivery: %s %0.2f micro-ops per cycle over %0d cycles, %0.0f%% from the micro-op cache (target 6.00, fails below %0.2f)",
        kernel, rate, cycles, share, rate_min);
    if (rate < rate_min) fail($sformatf("uop cache delivery: %s below %0.2f", kernel, rate_min));
  endfunction

  function void report_latency();
    if (uc_latencies.size() == 0) begin
      fail("redirect latency: no redirect delivered from the micro-op cache");
    end else begin
      $display("redirect latency, micro-op cache hit: %s cycles over %0d redirects (limit 6)",
               worst_mean(uc_latencies), uc_latencies.size());
      if (worst_of(uc_latencies) > 6) fail("redirect latency on a micro-op cache hit above 6");
    end
    if (ic_latencies.size() > 0) begin
      $display("redirect latency, instruction cache hit: %s cycles over %0d redirects (limit 9)",
               worst_mean(ic_latencies), ic_latencies.size());
      if (worst_of(ic_latencies) > 9) fail("redirect latency on an instruction cache hit above 9");
    end
  endfunction

  function void report_switch();
    $display(
        "path switch: fast to slow %s bubbles over %0d, slow to fast %s over %0d, %0d near a miss, %0d not predicted back to back (limit 1)",
        worst_mean(switch_bubbles[0]), switch_bubbles[0].size(), worst_mean(switch_bubbles[1]),
        switch_bubbles[1].size(), switches_near_miss, switches_apart);
    if (switch_over > 0)
      fail($sformatf(
           "path switch: %0d switches above one bubble, the first %s", switch_over, switch_first));
    if (switch_bubbles[0].size() == 0)
      fail("path switch: no switch from the fast to the slow path");
    if (switch_bubbles[1].size() == 0)
      fail("path switch: no switch from the slow to the fast path");
  endfunction

  function void report_mpki();
    real mpki;
    if (!mpki_started || !mpki_ended || mpki_end_insns <= mpki_start_insns) begin
      fail("direction accuracy: no measurement window");
      return;
    end
    if (get("redirect_targets", 0) != 0)
      foreach (target_count[t]) $display("redirects to %h: %0d", t, target_count[t]);
    mpki = 1000.0 * real'(mpki_end_miss - mpki_start_miss) /
        real'(mpki_end_insns - mpki_start_insns);
    if (mpki_bound) begin
      $display(
          "prediction accuracy: %s %0.2f mispredictions per 1,000 instructions over %0d (bound %0.2f)",
          kernel, mpki, mpki_end_insns - mpki_start_insns, mpki_max);
      if (mpki > mpki_max) fail($sformatf("prediction accuracy: %s above its bound", kernel));
    end else begin
      $display(
          "prediction accuracy: %s %0.2f mispredictions per 1,000 instructions over %0d (no bound)",
          kernel, mpki, mpki_end_insns - mpki_start_insns);
      if (mpki_info == 0) fail($sformatf("prediction accuracy: no bound given for %s", kernel));
    end
  endfunction

  function void expect_count(string what, int seen, int wanted);
    if (wanted > 0 && seen < wanted)
      fail($sformatf("cover %s: %0d, expected at least %0d", what, seen, wanted));
  endfunction

  // the counters read at the end of the run against what we saw
  function void check_counters();
    if (csr == null) return;
    if (csr.last_read_valid[EvUcBlocks] && csr.last_read[EvUcBlocks] < longint'(fast_blocks))
      fail($sformatf(
           "cuucblocks %0d below the %0d fast-path blocks delivered",
           csr.last_read[EvUcBlocks],
           fast_blocks
           ));
    if (csr.last_read_valid[EvPathSwitch] && csr.last_read[EvPathSwitch] < longint'(switches_seen))
      fail($sformatf(
           "cupathswitch %0d below the %0d path switches delivered",
           csr.last_read[EvPathSwitch],
           switches_seen
           ));
    if (expect_overrides > 0 && (!csr.last_read_valid[EvOverrides] ||
                                 csr.last_read[EvOverrides] < longint'(expect_overrides)))
      fail($sformatf("cover overrides: cuoverrides below %0d", expect_overrides));
  endfunction

  function void report();
    end_block();
    check_counters();
    $display(
        "fast path: %0d fast blocks, %0d slow blocks, %0d switches with a redirect, %0d fence.i with hits in flight, %0d fast blocks ended early",
        fast_blocks, slow_blocks, switch_redirects, fencei_in_flight, fast_early_ends);
    if (inclusion != 0)
      $display(
          "fast path: %0d windows refetched after a kill, %0d lines with both windows killed, %0d kills with a later hit first, %0d evictions known",
          kill_checks,
          kill_both,
          kill_hits,
          evictions_known
      );
    if (inclusion != 0 && probe != 0)
      $display(
          "inclusion probe: %0d hits read after a kill the design never saw, %0d read before it and passed over",
          probe_caught,
          probe_passed
      );
    $display(
        "steer: %0d overrides after an override with delivery held, %0d kills, %0d installs in the set and %0d fence.i with hits held, %0d starts refetched from the slow path",
        override_stall, kill_stalled, install_held, fencei_stalled, uc_replaced);
    $display("steer: FTQ full %0d times, filled from empty %0d times, %0d blocks traced again",
             ftq_full, ftq_from_empty, continuity);
    if (resident_to > 0) begin
      $display("fast path: %0d micro-ops checked resident, %0d from the slow path",
               resident_checked, resident_slow);
      if (resident_slow > 0)
        fail($sformatf(
             "resident window: %0d micro-ops from the slow path, the first at %s",
             resident_slow,
             resident_first
             ));
    end
    if (uc_block_pc != 0)
      $display(
          "fast path: %0d blocks at %h delivered whole from the micro-op cache",
          uc_blocks_matched,
          uc_block_pc
      );
    if (expect_wrong_overflow > 0)
      $display("return stack: %0d pushes at depth 32 squashed by a redirect", wrong_overflows);
    if (rate_to > 0) report_rate();
    if (latency_from > 0) report_latency();
    if (switch_from > 0) report_switch();
    if (mpki_to > 0) report_mpki();
    if (resident_to > 0 && resident_checked == 0) fail("resident window: nothing checked");
    expect_count("micro-op cache blocks", uc_blocks_matched, expect_uc_blocks);
    expect_count("switch with a redirect", switch_redirects, expect_switch_redirect);
    expect_count("fence.i with hits in flight", fencei_in_flight, expect_fencei_in_flight);
    expect_count("lines with both windows killed", kill_both, expect_kill_both);
    expect_count("wrong-path return-stack overflow", wrong_overflows, expect_wrong_overflow);
    expect_count("fast blocks ended early", fast_early_ends, expect_fast_early_end);
    expect_count("override after an override with delivery held", override_stall,
                 expect_override_stall);
    expect_count("kill with hits held", kill_stalled, expect_kill_stalled);
    expect_count("inclusion probe hits read after the kill", probe_caught, expect_probe_caught);
    expect_count("fence.i with hits held", fencei_stalled, expect_fencei_stalled);
    expect_count("install in the set with hits held", install_held, expect_install_held);
    expect_count("start refetched from the slow path", uc_replaced, expect_uc_replaced);
    expect_count("FTQ full", ftq_full, expect_ftq_full);
    expect_count("FTQ filled from empty", ftq_from_empty, expect_ftq_from_empty);
    expect_count("block traced again", continuity, expect_continuity);
  endfunction

endclass
