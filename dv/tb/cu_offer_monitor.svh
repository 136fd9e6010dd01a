// How blocks were offered in their P2 cycle, estimated from the ports
class cu_offer_monitor extends cu_fast_monitor;

  // A block steered in its P2 cycle shows its first micro-op this many cycles
  // after its trace record, by path. A block that waited as the head is later.
  localparam int FastOfferLag = 2;
  localparam int SlowOfferLag = 3;
  // an override costs two bubbles on the trace port
  localparam int OverrideLag = 3;
  // blocks traced after a back-end redirect that still count as right after it
  localparam int AfterRedirect = 4;
  localparam int LagBins = 10;

  typedef struct {
    bit traced;
    bit seen;
    bit decided;
    bit correct;
    bit resolved;
    longint traced_cycle;
    longint unsigned start;
    int len;
    // the micro-BTB's range, taken as the last final range of the same start
    int guess;
    int since_redirect;
    bit waited_full;
    bit miss_pending;
    bit queue_full;
    // traced an override's two bubbles after the block before it
    bit after_override;
    // cycles from this trace to the successor's, -1 while unknown
    int next_gap;
    bit from_uc;
    int lag;
  } offer_entry_t;

  typedef struct {
    ftq_ptr_t ptr;
    bit from_uc;
    longint traced_cycle;
  } offer_prev_t;

  // knobs
  int offer_check;
  int offer_trace;
  int chain_from;
  int chain_to;
  int first_miss_from;
  int expect_offer_p2;
  int expect_first_miss;
  int expect_offer_kept;
  int expect_offer_shortened;
  int expect_offer_lengthened;
  int expect_offer_lengthen_next;
  int expect_offer_bounced;
  int expect_cancel_override;
  int expect_cancel_redirect;
  int expect_held_full;
  int expect_held_miss;
  int expect_offer_after_full;

  offer_entry_t offered[128];
  int last_len[longint unsigned];
  bit fast_start[longint unsigned];

  // trace port order
  bit offer_have_trace;
  ftq_ptr_t offer_last_ptr;
  longint offer_last_cycle;
  bit redirect_between;
  int since_redirect;
  bit ftq_was_full;
  bit trace_last_cycle;

  // the block before, for path switches
  bit have_offer_prev;
  offer_prev_t offer_prev;
  bit redirect_after_prev;

  // port state
  int l2_outstanding;
  int l2_outstanding_before;
  longint last_stall;
  longint last_full_stall;
  bit last_p2;

  // counts
  int lags[2][LagBins];
  int p2_blocks[2];
  int later_blocks[2];
  int first_misses;
  int first_misses_p2;
  int first_miss_worst;
  int first_miss_over;
  string first_miss_text;
  int switches_near_miss_after;
  int switches_after_hit;
  int after_hit_worst;
  int switches_stalled;
  int kept;
  int shortened;
  int lengthened;
  int lengthened_next;
  int bounced;
  int cancel_override;
  int cancel_redirect;
  int held_full;
  int held_miss;
  int waited_full;
  int offered_after_full;
  longint uops_checked;
  int traces_checked;
  int chain_at_start;
  int chain_at_end;
  bit chain_started;
  bit chain_ended;

  function new(virtual cu_tb_if vif, cu_tb_cfg cfg, cu_backend backend, cu_commit_log log,
               bit uop_cache_built);
    super.new(vif, cfg, backend, log, uop_cache_built);
    offer_check = get("offer_check", 0);
    offer_trace = get("offer_trace", 0);
    chain_from = get("offer_chain_from", 0);
    chain_to = get("offer_chain_to", 0);
    first_miss_from = get("first_miss_from", 0);
    expect_offer_p2 = get("expect_offer_p2", 0);
    expect_first_miss = get("expect_first_miss", 0);
    expect_offer_kept = get("expect_offer_kept", 0);
    expect_offer_shortened = get("expect_offer_shortened", 0);
    expect_offer_lengthened = get("expect_offer_lengthened", 0);
    expect_offer_lengthen_next = get("expect_offer_lengthen_next", 0);
    expect_offer_bounced = get("expect_offer_bounced", 0);
    expect_cancel_override = get("expect_cancel_override", 0);
    expect_cancel_redirect = get("expect_cancel_redirect", 0);
    expect_held_full = get("expect_held_full", 0);
    expect_held_miss = get("expect_held_miss", 0);
    expect_offer_after_full = get("expect_offer_after_full", 0);
    chain_started = 0;
    chain_ended = 0;
    reset();
  endfunction

  function void reset();
    super.reset();
    foreach (offered[i]) offered[i] = '{default: 0};
    last_len.delete();
    fast_start.delete();
    offer_have_trace = 0;
    redirect_between = 0;
    since_redirect = 0;
    ftq_was_full = 0;
    trace_last_cycle = 0;
    have_offer_prev = 0;
    redirect_after_prev = 0;
    l2_outstanding = 0;
    l2_outstanding_before = 0;
    last_stall = -1;
    last_full_stall = -1000;
    last_p2 = 0;
  endfunction

  // -------------------------------------------------------------------------
  // Trace port
  // -------------------------------------------------------------------------
  static function longint unsigned low_addr(longint unsigned addr);
    return addr & 64'hFFFF_FFFF_FFFF;
  endfunction

  function void note_trace();
    pred_trace_t t;
    int k, distance, queued;
    bit follows;
    if (!vif.trace_valid) return;
    t = vif.trace;
    k = cu_trace_checker::key(t.ptr);
    follows = offer_have_trace && !redirect_between && t.ptr == ftq_inc(offer_last_ptr);

    // A cancelled block that the FTQ tail kept would leave its entry untraced.
    if (offer_have_trace) begin
      traces_checked++;
      distance = ptr_distance(offer_last_ptr, t.ptr);
      if (offer_check != 0 && distance >= 2 && distance < int'(FtqDepth))
        fail($sformatf(
             "FTQ entry %0d.%0d traced after %0d.%0d, so %0d entries between were never traced",
             t.ptr.wrap,
             t.ptr.idx,
             offer_last_ptr.wrap,
             offer_last_ptr.idx,
             distance - 1
             ));
    end

    // successor gap of the block before
    if (follows) begin
      int previous;
      previous = cu_trace_checker::key(offer_last_ptr);
      offered[previous].next_gap = int'(now - offer_last_cycle);
      resolve(previous);
    end

    offered[k] = '{default: 0};
    offered[k].traced = 1;
    offered[k].traced_cycle = now;
    offered[k].start = low_addr(longint'(t.start));
    offered[k].len = int'(t.len);
    offered[k].guess = last_len.exists(offered[k].start) ? last_len[offered[k].start] :
        int'(BlockParcels);
    offered[k].since_redirect = since_redirect;
    offered[k].waited_full = follows && ftq_was_full && now - offer_last_cycle > 1;
    offered[k].miss_pending = l2_outstanding_before > 0 || l2_outstanding > 0;
    offered[k].queue_full = now - last_full_stall <= 2;
    offered[k].after_override = follows && now - offer_last_cycle == OverrideLag;
    offered[k].next_gap = -1;
    last_len[offered[k].start] = offered[k].len;
    since_redirect++;

    queued = have_commit ? ptr_distance(commit_ptr, t.ptr) : ptr_pos(t.ptr) + 1;
    ftq_was_full = queued >= int'(FtqDepth);
    offer_have_trace = 1;
    offer_last_ptr = t.ptr;
    offer_last_cycle = now;
    redirect_between = 0;
  endfunction

  // -------------------------------------------------------------------------
  // Delivery port
  // -------------------------------------------------------------------------
  // Every micro-op, on either path, must lie in the range of the record last
  // traced for its entry. A cancelled block reuses the entry of the block that
  // replaces it, so any micro-op of it that arrives fails here.
  function void check_against_trace(uop_t u);
    pred_trace_t t;
    int k;
    longint unsigned expected;
    k = cu_trace_checker::key(u.ftq);
    if (!backend.trace.have[k]) return;
    t = backend.trace.records[k];
    uops_checked++;
    expected = low_addr(longint'(t.start) + 2 * longint'(u.offset));
    if (low_addr(longint'(u.pc)) != expected)
      fail($sformatf(
           "micro-op of entry %0d.%0d at %h, but the block traced there starts at %h: %s",
           u.ftq.wrap,
           u.ftq.idx,
           low_addr(
               longint'(u.pc)
           ),
           t.start,
           cu_backend::uop_text(
               u
           )
           ));
    else if (int'(u.offset) >= int'(t.len))
      fail($sformatf(
           "micro-op past the final length %0d of the block at %h: %s",
           t.len,
           t.start,
           cu_backend::uop_text(
               u
           )
           ));
  endfunction

  function void note_lanes(int quiet);
    int bubbles;
    bubbles = quiet;
    for (int lane = 0; lane < DeliverWidth; lane++) begin
      uop_t u;
      int   k;
      if (!vif.deliver_valid[lane]) break;
      u = vif.deliver_uop[lane];
      k = cu_trace_checker::key(u.ftq);
      if (offered[k].traced && !offered[k].seen) begin
        offered[k].seen = 1;
        offered[k].from_uc = u.from_uc;
        offered[k].lag = int'(now - offered[k].traced_cycle);
      end
      if (!vif.deliver_ready) continue;
      if (offer_check != 0) check_against_trace(u);
      if (offered[k].seen && !offered[k].decided) begin
        offered[k].decided = 1;
        offered[k].correct = backend.lane_correct[lane];
        if (offered[k].correct) take_offered(k, u, bubbles);
      end
      bubbles = 0;
    end
  endfunction

  function bit offered_in_p2(int k);
    return offered[k].lag <= (offered[k].from_uc ? FastOfferLag : SlowOfferLag);
  endfunction

  // first correct-path micro-op of a traced block
  function void take_offered(int k, uop_t u, int quiet);
    bit p2;
    bit switched;
    bit path_switch;
    int path;
    p2   = offered_in_p2(k);
    path = int'(offered[k].from_uc);
    lags[path][offered[k].lag<LagBins?offered[k].lag : LagBins-1]++;
    if (p2) begin
      p2_blocks[path]++;
    end else begin
      later_blocks[path]++;
      if (offered[k].queue_full) held_full++;
      if (offered[k].miss_pending) held_miss++;
    end
    if (offered[k].waited_full) begin
      waited_full++;
      if (p2) offered_after_full++;
    end
    last_p2 = p2;

    // A fast block, then a slow one right after a back-end redirect, once the
    // windows are warm. A start that came from the fast path before hit on its
    // first instruction, so its switch is counted apart and not held to the
    // bubble limit.
    switched = have_offer_prev && !redirect_after_prev && offer_prev.from_uc &&
        !offered[k].from_uc && offer_prev.ptr == ftq_dec(u.ftq);
    switched = switched && offered[k].traced_cycle - offer_prev.traced_cycle == 1;
    switched = switched && first_miss_from > 0 && backend.pos >= first_miss_from;
    if (switched && offered[k].since_redirect < AfterRedirect) begin
      if (fast_start.exists(offered[k].start)) begin
        switches_after_hit++;
        if (quiet > after_hit_worst) after_hit_worst = quiet;
      end else if (now - last_ar_cycle <= MissGuard) begin
        switches_near_miss_after++;
      end else if (last_stall >= offer_prev.traced_cycle) begin
        switches_stalled++;
      end else begin
        first_misses++;
        if (p2) first_misses_p2++;
        if (quiet > first_miss_worst) first_miss_worst = quiet;
        if (quiet > 1) begin
          if (first_miss_over == 0)
            first_miss_text = $sformatf(
                "%0d bubbles before %s at cycle %0d", quiet, cu_backend::uop_text(u), now
            );
          first_miss_over++;
        end
      end
    end

    // path switches for +offer_trace
    path_switch = have_offer_prev && !redirect_after_prev && offer_prev.ptr == ftq_dec(u.ftq) &&
        offer_prev.from_uc != offered[k].from_uc;
    if (offer_trace != 0 && path_switch)
      $display(
          "offer trace: cycle %0d switch to the %s path at %0d.%0d, traced %0d after its predecessor, lag %0d, %0d bubbles",
          now,
          offered[k].from_uc ? "fast" : "slow",
          u.ftq.wrap,
          u.ftq.idx,
          offered[k].traced_cycle - offer_prev.traced_cycle,
          offered[k].lag,
          quiet
      );

    if (offered[k].from_uc) fast_start[offered[k].start] = 1;
    have_offer_prev = 1;
    redirect_after_prev = 0;
    offer_prev.ptr = u.ftq;
    offer_prev.from_uc = offered[k].from_uc;
    offer_prev.traced_cycle = offered[k].traced_cycle;
    resolve(k);
  endfunction

  // Once both the path and the successor's trace are known: a successor one
  // cycle later means P3 kept the micro-BTB's block, three cycles an override.
  function void resolve(int k);
    bit p2;
    bit overridden;
    bit bounce_lag;
    bit cached_before;
    int first_parcel;
    if (!offered[k].decided || !offered[k].correct || offered[k].resolved ||
        offered[k].next_gap < 0)
      return;
    offered[k].resolved = 1;
    p2 = offered_in_p2(k);
    overridden = offered[k].next_gap == OverrideLag;
    first_parcel = int'((offered[k].start >> 1) % BlockParcels);

    // A bounce can leave the slow path a cycle after a plain slow dispatch,
    // so a block right after an override may show one cycle more.
    bounce_lag = p2 || (offered[k].after_override && offered[k].lag == SlowOfferLag + 1);
    cached_before = fast_start.exists(offered[k].start);
    if (!offered[k].from_uc && overridden && offered[k].len > offered[k].guess && cached_before &&
        bounce_lag)
      bounced++;
    if (offer_trace != 0)
      $display(
          "offer trace: entry %0d.%0d traced at cycle %0d, start %h, guess %0d, final %0d, %s path, lag %0d, successor %0d cycles later%s",
          k >> FtqIdxWidth,
          k % (1 << FtqIdxWidth),
          offered[k].traced_cycle,
          offered[k].start,
          offered[k].guess,
          offered[k].len,
          offered[k].from_uc ? "fast" : "slow",
          offered[k].lag,
          offered[k].next_gap,
          cached_before ? ", start cached before" : ""
      );

    if (!p2) return;
    if (overridden) cancel_override++;
    if (!offered[k].from_uc) return;
    if (offered[k].next_gap == 1) kept++;
    if (overridden && offered[k].len < offered[k].guess) shortened++;
    if (overridden && offered[k].len > offered[k].guess) begin
      lengthened++;
      if (first_parcel + offered[k].len > int'(BlockParcels) &&
          first_parcel + offered[k].guess <= int'(BlockParcels))
        lengthened_next++;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Per cycle
  // -------------------------------------------------------------------------
  function void sample ();
    int quiet;
    bit streaming;
    // bubbles before this cycle's lanes, which the fast monitor clears
    quiet = idle_since;
    super.sample();
    l2_outstanding_before = l2_outstanding;
    if (vif.arvalid && vif.arready) l2_outstanding++;
    if (vif.rvalid && vif.rready && vif.r.last && l2_outstanding > 0) l2_outstanding--;
    if (!vif.deliver_ready) last_stall = now;
    if (!vif.deliver_ready && vif.deliver_valid[DeliverWidth-1]) last_full_stall = now;

    note_trace();
    note_lanes(quiet);

    if (vif.be_redirect_valid) begin
      // the predictor ran up to the redirect, so a P2 block was in flight
      streaming = vif.trace_valid || trace_last_cycle;
      if (streaming && last_p2) cancel_redirect++;
      since_redirect = 0;
      redirect_between = 1;
      redirect_after_prev = 1;
    end
    trace_last_cycle = vif.trace_valid;

    if (chain_from > 0 && !chain_started && backend.pos >= chain_from) begin
      chain_started  = 1;
      chain_at_start = backend.trace.chain_breaks;
    end
    if (chain_to > 0 && chain_started && !chain_ended && backend.pos >= chain_to) begin
      chain_ended  = 1;
      chain_at_end = backend.trace.chain_breaks;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Report
  // -------------------------------------------------------------------------
  function string lag_text(int path);
    string text;
    text = "";
    for (int i = 0; i < LagBins; i++)
    if (lags[path][i] > 0)
      text = {text, $sformatf(" %0d%s:%0d", i, i == LagBins - 1 ? "+" : "", lags[path][i])};
    return text == "" ? " none" : text;
  endfunction

  function void report();
    super.report();
    $display("offer: first micro-op after the trace, fast path:%s, slow path:%s", lag_text(1),
             lag_text(0));
    $display(
        "offer: %0d fast and %0d slow blocks steered in their P2 cycle, %0d fast and %0d slow later",
        p2_blocks[1], p2_blocks[0], later_blocks[1], later_blocks[0]);
    $display(
        "offer: %0d fast-to-slow switches right after a redirect (%0d P2 blocks), worst %0d bubbles, %0d near a miss, %0d with a stall",
        first_misses, first_misses_p2, first_miss_worst, switches_near_miss_after,
        switches_stalled);
    $display("offer: %0d such switches to a start cached before, worst %0d bubbles",
             switches_after_hit, after_hit_worst);
    $display(
        "offer: fast P2 blocks %0d kept, %0d shortened, %0d lengthened (%0d into the next window), %0d P2 hits bounced to the slow path",
        kept, shortened, lengthened, lengthened_next, bounced);
    $display(
        "offer: %0d overrides of a P2 block, %0d redirects while P2 blocks streamed, %0d blocks held behind a full queue, %0d behind a miss",
        cancel_override, cancel_redirect, held_full, held_miss);
    $display(
        "offer: %0d blocks waited for FTQ room, %0d of them steered in their P2 cycle, %0d micro-ops and %0d trace pointers checked",
        waited_full, offered_after_full, uops_checked, traces_checked);
    if (first_miss_over > 0)
      fail($sformatf(
           "first miss: %0d switches above one bubble, the first %s",
           first_miss_over,
           first_miss_text
           ));
    // no early redirect is due in the window, so the trace chain must hold exactly
    if (chain_from > 0) begin
      if (!chain_ended) chain_at_end = backend.trace.chain_breaks;
      if (!chain_started || (chain_to > 0 && !chain_ended))
        fail($sformatf("chain breaks: log positions %0d to %0d not reached", chain_from, chain_to));
      else if (chain_at_end != chain_at_start)
        fail($sformatf(
             "chain breaks: %0d from log position %0d", chain_at_end - chain_at_start, chain_from));
      else $display("offer: no chain break from log position %0d", chain_from);
    end
    expect_count("blocks steered in their P2 cycle", p2_blocks[0] + p2_blocks[1], expect_offer_p2);
    expect_count("fast-to-slow switch right after a redirect", first_misses, expect_first_miss);
    expect_count("fast P2 block kept", kept, expect_offer_kept);
    expect_count("fast P2 block shortened", shortened, expect_offer_shortened);
    expect_count("fast P2 block lengthened", lengthened, expect_offer_lengthened);
    expect_count("fast P2 block lengthened into the next window", lengthened_next,
                 expect_offer_lengthen_next);
    expect_count("P2 hit bounced to the slow path", bounced, expect_offer_bounced);
    expect_count("override of a P2 block", cancel_override, expect_cancel_override);
    expect_count("redirect while P2 blocks streamed", cancel_redirect, expect_cancel_redirect);
    expect_count("block held behind a full queue", held_full, expect_held_full);
    expect_count("block held behind a miss", held_miss, expect_held_miss);
    expect_count("P2 offer after the FTQ was full", offered_after_full, expect_offer_after_full);
  endfunction

endclass
