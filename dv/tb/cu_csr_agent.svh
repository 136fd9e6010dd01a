// Register port driver with a model of the shadows and counter bounds
class cu_csr_agent;

  typedef struct {
    csr_req_t req;
    logic [Xlen-1:0] rdata;
    bit error;
    bit check_data;
    int counter;
    int tag;
  } expect_t;

  // testbench totals since reset, one per cycle
  typedef struct {
    longint unsigned cycles;
    longint unsigned uops;
    longint unsigned idle;
    longint unsigned redirects;
    longint unsigned blocks;
    longint unsigned requests;
  } totals_t;

  // deliver_ready_i low this long before a read of cuuops or cuidle
  localparam int QuietCycles = 8;
  localparam int HistoryLen = QuietCycles + 1;

  virtual cu_tb_if vif;
  cu_tb_cfg cfg;
  cu_rng rng;
  cu_ptw_model ptw;
  bit uop_cache_built;
  bit prefetch_built;

  csr_req_t queue[$];
  int tag_queue[$];
  bit busy;
  csr_req_t current;
  int current_tag;
  bit resp_due;
  expect_t pending;

  satp_t satp;
  logic [1:0] ctrl;
  logic [7:0] pmp_cfg[PmpEntries];
  logic [PmpAddrWidth-1:0] pmp_addr[PmpEntries];

  // per-cycle totals, newest last
  totals_t history[$];
  longint unsigned cycles;
  longint unsigned blocks_traced;
  longint unsigned ar_requests;
  // set by the environment from the L2 model before each sample
  longint unsigned l2_stale;
  int backend_redirects;

  // quiet delivery for exact counter reads
  bit hold_ready;
  int quiet_cycles;

  // last value read from each counter since reset
  longint unsigned last_read[NumEvents];
  bit last_read_valid[NumEvents];

  // reads at the two ends of a measurement window (tags 1 and 2)
  longint unsigned window_value[2][NumEvents];
  bit window_seen[2][NumEvents];

  int errors;
  int accesses;
  int counter_checks;
  int exact_checks;
  int counter_writes;
  int pmp_reads;

  function new(virtual cu_tb_if vif, cu_tb_cfg cfg, cu_ptw_model ptw, bit uop_cache_built,
               bit prefetch_built);
    this.vif = vif;
    this.cfg = cfg;
    this.ptw = ptw;
    this.uop_cache_built = uop_cache_built;
    this.prefetch_built = prefetch_built;
    rng = new(cfg.seed * 13 + 5);
    reset();
  endfunction

  function void reset();
    queue.delete();
    tag_queue.delete();
    busy = 0;
    resp_due = 0;
    satp = '0;
    ctrl = {prefetch_built, uop_cache_built};
    foreach (pmp_cfg[i]) pmp_cfg[i] = '0;
    foreach (pmp_addr[i]) pmp_addr[i] = '0;
    history.delete();
    cycles = 0;
    blocks_traced = 0;
    ar_requests = 0;
    backend_redirects = 0;
    hold_ready = 0;
    quiet_cycles = 0;
    foreach (last_read_valid[i]) last_read_valid[i] = 0;
    foreach (window_seen[i, j]) window_seen[i][j] = 0;
    ptw.mode = SatpBare;
    ptw.asid = '0;
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR %0t csr: %s", $time, msg);
  endfunction

  function bit idle();
    return queue.size() == 0 && !busy && !resp_due;
  endfunction

  function void read(logic [CsrAddrWidth-1:0] addr, int tag = 0);
    csr_req_t r;
    r.addr  = addr;
    r.write = 1'b0;
    r.wdata = '0;
    queue.push_back(r);
    tag_queue.push_back(tag);
  endfunction

  // every counter once, tagged for a measurement window
  function void read_counters(int tag = 0);
    for (int i = 0; i < NumEvents; i++) read(CsrEventBase + 12'(i), tag);
  endfunction

  function void write(logic [CsrAddrWidth-1:0] addr, logic [Xlen-1:0] data);
    csr_req_t r;
    r.addr  = addr;
    r.write = 1'b1;
    r.wdata = data;
    queue.push_back(r);
    tag_queue.push_back(0);
  endfunction

  static function bit is_counter(logic [CsrAddrWidth-1:0] addr);
    return addr[11:4] == CsrEventBase[11:4];
  endfunction

  static function bit is_pmp(logic [CsrAddrWidth-1:0] addr);
    return addr == CsrPmpcfg0 || addr == CsrPmpcfg2 || addr[11:4] == CsrPmpaddrBase[11:4];
  endfunction

  // A configuration byte as stored at the 64-byte grain. NA4 is not
  // selectable there, so a write of it leaves the entry OFF.
  static function logic [7:0] pmp_cfg_stored(logic [7:0] value);
    logic [7:0] stored;
    stored = value & 8'h9F;
    if (stored[4:3] == 2'(PmpNa4)) stored[4:3] = 2'(PmpOff);
    return stored;
  endfunction

  // pmpaddr as read, which is also what fetch is checked against: bits 2:0
  // read as ones in NAPOT, bits 3:0 as zeros in OFF and TOR
  static function logic [PmpAddrWidth-1:0] pmp_addr_view(logic [PmpAddrWidth-1:0] stored,
                                                          logic [7:0] cfg);
    if (cfg[4:3] == 2'(PmpNapot)) return stored | PmpAddrWidth'(4'h7);
    return stored & ~PmpAddrWidth'(4'hF);
  endfunction

  // privileged architecture: a locked entry ignores writes, and so does the
  // address below a locked TOR entry
  function bit pmp_addr_locked(int i);
    if (pmp_cfg[i][7]) return 1;
    return i + 1 < PmpEntries && pmp_cfg[i+1][7] && pmp_cfg[i+1][4:3] == 2'b01;
  endfunction

  // reads whose value is checked exactly, so delivery must be quiet around them
  static function bit needs_quiet(csr_req_t r);
    return !r.write && is_counter(r.addr) &&
        (r.addr[3:0] == 4'(EvUops) || r.addr[3:0] == 4'(EvDeliverIdle));
  endfunction

  function void random_access(bit satp_free);
    int pick;
    pick = rng.range(0, 99);
    if (pick < 40) begin
      read(CsrEventBase + 12'(rng.range(0, NumEvents - 1)));
    end else if (pick < 55) begin
      read(CsrSatp);
    end else if (pick < 65 && satp_free) begin
      logic [Xlen-1:0] value;
      value = {rng.next()};
      // legal and illegal modes alike
      value[63:60] = 4'(rng.chance(50) ? rng.range(0, 15) : (rng.chance(50) ? 8 : 9));
      write(CsrSatp, value);
    end else if (pick < 75) begin
      read(CsrCtrl);
    end else if (pick < 85) begin
      write(CsrCtrl, {rng.next()});
    end else if (pick < 92) begin
      write(CsrEventBase + 12'(rng.range(0, NumEvents - 1)), rng.chance(50) ? '0 : {rng.next()});
    end else begin
      logic [CsrAddrWidth-1:0] addr;
      // neighbours of the listed addresses half of the time
      if (rng.chance(50)) begin
        addr = 12'(rng.range(0, 4095));
      end else begin
        pick = rng.range(0, 3);
        case (pick)
          0: addr = CsrSatp + 12'(rng.chance(50) ? 1 : -1);
          1: addr = CsrCtrl + 12'(rng.chance(50) ? 1 : -1);
          2: addr = CsrEventBase - 12'(rng.range(1, 8));
          default: addr = CsrEventBase + 12'(rng.range(NumEvents, NumEvents + 7));
        endcase
      end
      if (addr == CsrSatp || addr == CsrCtrl || is_counter(addr) || is_pmp(addr)) addr = 12'h7C1;
      if (rng.chance(50)) read(addr);
      else write(addr, {rng.next()});
    end
  endfunction

  function expect_t respond(csr_req_t r, int tag);
    expect_t e;
    e.req = r;
    e.rdata = '0;
    e.error = 0;
    e.check_data = 1;
    e.counter = -1;
    e.tag = tag;
    if (r.addr == CsrSatp) begin
      if (r.write) begin
        satp_t w;
        w = r.wdata;
        if (w.mode == SatpBare || w.mode == SatpSv39 || w.mode == SatpSv48) satp.mode = w.mode;
        satp.asid = w.asid;
        satp.ppn  = w.ppn;
        ptw.mode  = satp.mode;
        ptw.asid  = satp.asid;
      end else begin
        e.rdata = satp;
      end
    end else if (r.addr == CsrCtrl) begin
      if (r.write) ctrl = r.wdata[1:0] & {prefetch_built, uop_cache_built};
      else e.rdata = {62'b0, ctrl};
    end else if (r.addr == CsrPmpcfg0 || r.addr == CsrPmpcfg2) begin
      int base = r.addr == CsrPmpcfg2 ? 8 : 0;
      for (int b = 0; b < 8; b++) begin
        if (r.write && !pmp_cfg[base+b][7]) pmp_cfg[base+b] = pmp_cfg_stored(r.wdata[b*8+:8]);
        if (!r.write) e.rdata[b*8+:8] = pmp_cfg[base+b];
      end
      if (!r.write) pmp_reads++;
    end else if (r.addr[11:4] == CsrPmpaddrBase[11:4]) begin
      int i = int'(r.addr[3:0]);
      if (r.write && !pmp_addr_locked(i)) pmp_addr[i] = r.wdata[PmpAddrWidth-1:0];
      if (!r.write) e.rdata = Xlen'(pmp_addr_view(pmp_addr[i], pmp_cfg[i]));
      if (!r.write) pmp_reads++;
    end else if (is_counter(r.addr)) begin
      e.check_data = 0;
      if (r.write) begin
        counter_writes++;
        e.error = 1;
      end else begin
        e.counter = int'(r.addr[3:0]);
      end
    end else begin
      e.error = 1;
      e.check_data = 0;
    end
    return e;
  endfunction

  // The back end reads hold_ready after this runs and keeps deliver_ready_i low.
  function void drive();
    bit head_quiet;
    head_quiet = !busy && queue.size() > 0 && needs_quiet(queue[0]);
    if (!busy && queue.size() > 0 && (!head_quiet || quiet_cycles >= QuietCycles)) begin
      busy = 1;
      current = queue.pop_front();
      current_tag = tag_queue.pop_front();
    end
    hold_ready = head_quiet || (busy && needs_quiet(current)) ||
        (resp_due && needs_quiet(pending.req));
    vif.csr_valid = busy;
    vif.csr = current;
  endfunction

  function void check_counter(expect_t e, longint unsigned value, string what);
    totals_t early, late;
    longint unsigned low, high;
    early = history[0];
    late  = history[$];
    low   = 0;
    high  = late.cycles * DeliverWidth;
    case (e.counter)
      int'(EvUops), int'(EvDeliverIdle): begin
        low  = e.counter == int'(EvUops) ? late.uops : late.idle;
        high = low;
        if (e.counter == int'(EvUops) ? early.uops != late.uops : early.idle != late.idle)
          fail($sformatf("%s: delivery was not quiet before the read", what));
        exact_checks++;
      end
      int'(EvRedirects): low = early.redirects;
      int'(EvBlocks): low = early.blocks;
      // prefetch reads also go out on AR, so the bound holds only without them
      int'(EvIcacheMiss): low = prefetch_built ? 0 : early.requests;
      default: ;
    endcase
    if (last_read_valid[e.counter] && last_read[e.counter] > low) low = last_read[e.counter];
    counter_checks++;
    if (value < low || value > high)
      fail($sformatf("%s: %0d outside [%0d, %0d]", what, value, low, high));
    last_read[e.counter] = value;
    last_read_valid[e.counter] = 1;
    if (e.tag > 0) begin
      window_value[e.tag-1][e.counter] = value;
      window_seen[e.tag-1][e.counter]  = 1;
    end
  endfunction

  function void check(expect_t e, csr_resp_t resp);
    string what;
    what = $sformatf("%s %h", e.req.write ? "write" : "read", e.req.addr);
    if (resp.error != e.error)
      fail($sformatf("%s: error %0d, expected %0d", what, resp.error, e.error));
    if (e.check_data && resp.rdata != e.rdata)
      fail($sformatf("%s: rdata %h, expected %h", what, resp.rdata, e.rdata));
    if (e.counter >= 0) check_counter(e, longint'(resp.rdata), what);
  endfunction

  // totals must be pushed by the back end before this runs
  function void sample (longint unsigned uops_total, longint unsigned idle_total);
    totals_t t;
    cycles++;
    if (vif.trace_valid) blocks_traced++;
    if (vif.arvalid && vif.arready) ar_requests++;
    quiet_cycles = vif.deliver_ready ? 0 : quiet_cycles + 1;
    t.cycles = cycles;
    t.uops = uops_total;
    t.idle = idle_total;
    t.redirects = longint'(backend_redirects);
    t.blocks = blocks_traced;
    // a line sent again after its fill went stale is the same demand miss
    t.requests = ar_requests > l2_stale ? ar_requests - l2_stale : 0;
    history.push_back(t);
    if (history.size() > HistoryLen) void'(history.pop_front());

    if (resp_due) begin
      resp_due = 0;
      if (!vif.csr_resp_valid) fail($sformatf("no response to access of %h", pending.req.addr));
      else check(pending, vif.csr_resp);
    end else if (vif.csr_resp_valid) begin
      fail("response without an access");
    end

    if (busy && vif.csr_ready) begin
      busy = 0;
      accesses++;
      pending  = respond(current, current_tag);
      resp_due = 1;
    end
  endfunction

endclass
