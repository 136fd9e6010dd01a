// Fills, kills, invalidations and fence.i in the micro-op cache rows of a hot
// block while the fast path reads it, estimated from the ports
class cu_row_race;

  typedef enum int {
    RaceFill,
    RaceEvict,
    RaceInval,
    RaceFencei,
    RaceKinds
  } race_e;

  typedef struct {
    race_e  kind;
    longint cycle;
  } event_t;

  // Cycles of fast-path delivery of the hot block that must lie before and
  // after an event. A window's fill is written some cycles after its
  // slow-path allocation, so a fill gets a wider span than a kill.
  localparam int FillBefore = 24;
  localparam int FillAfter = 24;
  localparam int KillBefore = 4;
  localparam int KillAfter = 6;
  localparam int FenceBefore = 2;

  bit enabled;
  longint unsigned hot_window;
  int hot_sets[2];
  int expect_count[RaceKinds];

  int errors;
  longint now;
  bit reported;
  longint hot_last;
  event_t pending[$];
  int seen[RaceKinds];
  int raced[RaceKinds];
  bit have_cold;
  ftq_ptr_t cold_ftq;
  longint unsigned ar_line[NumMshrs];
  bit ar_stale[NumMshrs];

  function new();
    longint unsigned pc;
    string names[RaceKinds];
    names = '{"fill", "evict", "inval", "fencei"};
    enabled = $value$plusargs("race_pc=%h", pc);
    hot_window = pc >> 5;
    hot_sets[0] = int'(hot_window % 64);
    hot_sets[1] = int'((hot_window + 1) % 64);
    foreach (expect_count[k]) expect_count[k] = cu_fast_monitor::get({"expect_race_", names[k]}, 0);
    errors = 0;
    reported = 0;
    hot_last = -1000;
    have_cold = 0;
    foreach (ar_stale[i]) ar_stale[i] = 1;
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR race: cycle %0d: %s", now, msg);
  endfunction

  function bit in_hot_rows(longint unsigned window);
    return int'(window % 64) == hot_sets[0] || int'(window % 64) == hot_sets[1];
  endfunction

  function bit is_hot(longint unsigned window);
    return window == hot_window || window == hot_window + 1;
  endfunction

  // a line touches the hot rows when either of its windows does
  function bit line_in_hot_rows(longint unsigned line);
    return in_hot_rows(line * 2) || in_hot_rows(line * 2 + 1);
  endfunction

  function void note(race_e kind);
    event_t e;
    int span;
    seen[kind]++;
    span = kind == RaceFill ? FillBefore : (kind == RaceFencei ? FenceBefore : KillBefore);
    if (hot_last < now - span) return;
    if (kind == RaceFencei) begin
      raced[kind]++;
      return;
    end
    e.kind  = kind;
    e.cycle = now;
    pending.push_back(e);
  endfunction

  function void sample (virtual cu_tb_if vif, cu_backend backend);
    bit hot;
    if (!enabled) return;
    now = backend.now;

    // fast-path reads of the hot block and slow-path blocks of other windows in its rows
    hot = 0;
    if (vif.deliver_ready) begin
      for (int lane = 0; lane < DeliverWidth; lane++) begin
        uop_t u;
        longint unsigned window;
        bit cold;
        if (!vif.deliver_valid[lane]) break;
        u = vif.deliver_uop[lane];
        window = longint'(u.pc[47:0]) >> 5;
        if (u.from_uc && is_hot(window)) hot = 1;
        cold = !u.from_uc && backend.lane_correct[lane] && u.uclass != UcFault;
        cold &= !is_hot(window) && in_hot_rows(window) && !(have_cold && u.ftq == cold_ftq);
        if (cold) begin
          have_cold = 1;
          cold_ftq  = u.ftq;
          note(RaceFill);
        end
      end
    end

    // events that the next fast-path read of the hot block closes
    for (int i = pending.size() - 1; i >= 0; i--) begin
      int after;
      after = pending[i].kind == RaceFill ? FillAfter : KillAfter;
      if (hot && now > pending[i].cycle) begin
        raced[pending[i].kind]++;
        pending.delete(i);
      end else if (now >= pending[i].cycle + after) begin
        pending.delete(i);
      end
    end
    if (hot) hot_last = now;

    // installs, which evict a line of the set, and invalidations
    if (vif.arvalid && vif.arready) begin
      ar_line[vif.ar.id]  = longint'(vif.ar.addr) >> 6;
      ar_stale[vif.ar.id] = 0;
    end
    if (vif.rvalid && vif.rready && vif.r.last && !ar_stale[vif.r.id]) begin
      if (line_in_hot_rows(ar_line[vif.r.id])) note(RaceEvict);
      ar_stale[vif.r.id] = 1;
    end
    if (vif.inval_valid && vif.inval_ready) begin
      longint unsigned line;
      line = longint'(vif.inval_addr) >> 6;
      foreach (ar_line[i]) if (ar_line[i] == line) ar_stale[i] = 1;
      if (line_in_hot_rows(line)) note(RaceInval);
    end
    if (vif.be_redirect_valid && vif.be_redirect.cause == CauseFenceI) note(RaceFencei);
    if (backend.done && !reported) begin
      reported = 1;
      report();
    end
  endfunction

  function void report();
    string names[RaceKinds];
    names = '{"fill", "evict", "inval", "fencei"};
    $display(
        "row race: windows of the hot rows from the slow path %0d (%0d with the hot block read around them), installs %0d (%0d), invalidations %0d (%0d), fence.i %0d (%0d)",
        seen[RaceFill], raced[RaceFill], seen[RaceEvict], raced[RaceEvict], seen[RaceInval],
        raced[RaceInval], seen[RaceFencei], raced[RaceFencei]);
    foreach (expect_count[k]) begin
      if (raced[k] < expect_count[k])
        fail($sformatf(
             "cover race_%s: %0d, expected at least %0d", names[k], raced[k], expect_count[k]));
    end
  endfunction

endclass
