// Unit testbench of the instruction cache with an AXI4 memory model
module cu_tb_icache;
  import cu_pkg::*;

  localparam int unsigned DefaultSeed = 32'd41;
  localparam int unsigned RandomRequests = 3000;
  localparam int unsigned WatchdogCycles = 400000;
  // cycles a single request may take before we call the cache stuck
  localparam int unsigned RequestTimeout = 3000;
  localparam int unsigned PoolTags = 8;

  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [HalfLineBits-1:0] half_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic fetch_req_valid_i;
  // also raised for blocks that the steer stage offers but sends down the fast path
  logic fetch_may_valid_i;
  logic fetch_req_ready_o;
  ic_req_t fetch_req_i;
  logic fetch_resp_valid_o;
  ic_resp_t fetch_resp_o;
  logic fetch_flush_i;
  logic inval_valid_i;
  logic inval_ready_o;
  logic [PaddrWidth-1:0] inval_addr_i;
  logic fencei_i;
  // kills for the micro-op cache, checked only when a response repeats one
  logic [1:0] kill_valid_o;
  logic [1:0][IcacheSetWidth-1:0] kill_set_o;
  logic [1:0][IcacheWayWidth-1:0] kill_way_o;
  logic m_axi_arvalid_o;
  logic m_axi_arready_i;
  axi_ar_t m_axi_ar_o;
  logic m_axi_rvalid_i;
  logic m_axi_rready_o;
  axi_r_t m_axi_r_i;
  logic pf_valid_i;
  logic pf_ready_o;
  logic [LineAddrWidth-1:0] pf_line_i;
  logic pf_issue_o;
  logic [1:0] ev_miss_o;
  logic ev_stall_o;

  cu_icache dut (.*);

  // Prefetcher on the probe port, fed from a model of the FTQ read port
  localparam int unsigned RecentLines = 8;
  logic pf_enable;
  logic [FtqIdxWidth-1:0] ftq_idx;
  logic [PageOffsetWidth-1:0] ftq_offset[FtqDepth];
  logic [BlockLenWidth-1:0] ftq_len[FtqDepth];
  trans_t ftq_trans[FtqDepth];
  logic ftq_seen[FtqDepth];
  ftq_ptr_t ftq_steer;
  ftq_ptr_t ftq_tail;
  int unsigned ftq_count;
  squash_t pf_squash;
  ftq_ptr_t pf_final_ptr;
  logic [BlockLenWidth-1:0] pf_final_len;
  // the record of this cycle names a live entry, and that entry is the one read
  logic pf_final_live;
  logic pf_final_read;
  logic pf_ev_request;
  logic [1:0] pf_ev_drop;

  cu_prefetch u_prefetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (pf_enable),
      .ftq_idx_o       (ftq_idx),
      .ftq_offset_i    (ftq_offset[ftq_idx]),
      .ftq_len_i       (pf_final_read ? pf_final_len : ftq_len[ftq_idx]),
      .ftq_trans_i     (ftq_trans[ftq_idx]),
      .ftq_final_seen_i(pf_final_read || ftq_seen[ftq_idx]),
      .steer_ptr_i     (ftq_steer),
      .tail_ptr_i      (ftq_tail),
      .squash_i        (pf_squash),
      .inval_fire_i    (inval_valid_i && inval_ready_o),
      .inval_line_i    (inval_addr_i[PaddrWidth-1:LineOffsetWidth]),
      .fencei_i        (fencei_i),
      .probe_valid_o   (pf_valid_i),
      .probe_ready_i   (pf_ready_o),
      .probe_line_o    (pf_line_i),
      .probe_issue_i   (pf_issue_o),
      .ev_request_o    (pf_ev_request),
      .ev_drop_o       (pf_ev_drop)
  );

  // The FTQ's read port counts a final record of the same cycle as seen and
  // returns its length.
  assign pf_final_read = pf_final_live && (pf_final_ptr.idx == ftq_idx);

  int unsigned cycle = 0;
  int unsigned released_at = 0;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  ArHolds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (m_axi_arvalid_o && !m_axi_arready_i) |=> (m_axi_arvalid_o && $stable(
      m_axi_ar_o
  )))
  else $fatal(1, "AR withdrawn or changed before its handshake");

  // Memory: every line has a version, bumped when the bench rewrites it
  int unsigned epoch = 0;
  int unsigned line_ver[line_t];
  bit err_line[line_t];

  function automatic int unsigned version(line_t line);
    return epoch + (line_ver.exists(line) ? line_ver[line] : 0);
  endfunction

  function automatic half_t content(line_t line, int unsigned ver, bit half);
    half_t d;
    d[31:0]  = ver;
    d[63:32] = line[31:0];
    d[95:64] = {21'(line[LineAddrWidth-1:32]), half, 10'h2A5};
    for (int i = 3; i < 8; i++)
    d[i*32+:32] = (line[31:0] * 32'h9E37_79B9) ^ (ver * 32'h85EB_CA6B) ^ (i * 32'hC2B2_AE35) ^
          {31'b0, half};
    return d;
  endfunction

  // AXI slave
  int unsigned lat_min = 2, lat_max = 20, arready_pct = 80, r_pct = 80;
  bit hold_r = 0;
  bit os_valid[NumMshrs];
  line_t os_line[NumMshrs];
  int unsigned os_ver[NumMshrs];
  int unsigned os_ready_at[NumMshrs];
  int os_err_beat[NumMshrs];
  int unsigned os_beats[NumMshrs];
  int r_id = -1;
  int unsigned max_outstanding = 0;
  int unsigned ar_count = 0;
  int unsigned line_ar_count[line_t];

  function automatic int outstanding();
    int n = 0;
    foreach (os_valid[i]) n += os_valid[i];
    return n;
  endfunction

  function automatic bit line_outstanding(line_t line);
    foreach (os_valid[i]) if (os_valid[i] && os_line[i] == line) return 1;
    return 0;
  endfunction

  // AXI checks and the next beat, at the falling edge; the handshakes are taken at the rising edge
  task automatic axi_drive();
    m_axi_arready_i = ($urandom() % 100) < arready_pct;
    if (r_id < 0 && !hold_r && ($urandom() % 100) < r_pct) begin
      int ids[$];
      foreach (os_valid[i]) if (os_valid[i] && os_ready_at[i] <= cycle) ids.push_back(i);
      if (ids.size() > 0) begin
        ids.shuffle();
        r_id = ids[0];
      end
    end
    if (r_id >= 0) begin
      m_axi_rvalid_i = 1'b1;
      m_axi_r_i.id   = AxiIdWidth'(r_id);
      m_axi_r_i.data = content(os_line[r_id], os_ver[r_id], os_beats[r_id][0]);
      m_axi_r_i.resp = os_err_beat[r_id] == int'(os_beats[r_id]) ? 2'b10 : AxiRespOkay;
      m_axi_r_i.last = os_beats[r_id] == 1;
    end else begin
      m_axi_rvalid_i = 1'b0;
      m_axi_r_i = '0;
    end
  endtask

  task automatic axi_sample();
    if (rst_ni && cycle > released_at + 1 && !m_axi_rready_o) $fatal(1, "rready low after reset");
    if (m_axi_arvalid_o && m_axi_arready_i) begin
      int id = m_axi_ar_o.id;
      line_t line = m_axi_ar_o.addr[PaddrWidth-1:LineOffsetWidth];
      if (m_axi_ar_o.len != 8'd1 || m_axi_ar_o.size != AxiSize32B ||
          m_axi_ar_o.burst != AxiBurstIncr || m_axi_ar_o.prot != AxiProtInsn ||
          m_axi_ar_o.addr[LineOffsetWidth-1:0] != '0)
        $fatal(1, "malformed AR %p (cycle %0d)", m_axi_ar_o, cycle);
      if (os_valid[id]) $fatal(1, "AR id %0d already outstanding (cycle %0d)", id, cycle);
      if (line_outstanding(line)) $fatal(1, "second AR for line %h (cycle %0d)", line, cycle);
      os_valid[id] = 1;
      os_line[id] = line;
      os_ver[id] = version(line);
      os_ready_at[id] = cycle + lat_min + $urandom() % (lat_max - lat_min + 1);
      os_err_beat[id] = err_line.exists(line) ? int'($urandom() % 2) : -1;
      os_beats[id] = 0;
      ar_count++;
      line_ar_count[line] = (line_ar_count.exists(line) ? line_ar_count[line] : 0) + 1;
      if (outstanding() > NumMshrs) $fatal(1, "more than %0d outstanding", NumMshrs);
      if (outstanding() > max_outstanding) max_outstanding = outstanding();
    end
    if (m_axi_rvalid_i && m_axi_rready_o) begin
      os_beats[r_id]++;
      if (os_beats[r_id] == 2) os_valid[r_id] = 0;
      r_id = -1;
    end
  endtask

  // Fetch requester and its checks
  typedef enum int {
    ReqIdle,
    ReqPresent,
    ReqWait
  } req_state_e;
  req_state_e req_state;
  ic_req_t cur;
  int unsigned cur_ver_lo, cur_ver_hi;
  bit cur_must_hit;
  bit cur_fenced;
  int unsigned cur_accept_cycle;
  bit resident[line_t];
  bit track_resident = 1;
  line_t pool_tag[PoolTags];
  int unsigned flush_pct = 0, inval_pct = 0, fence_permille = 0;
  int unsigned done_requests = 0, hits_checked = 0, errors_seen = 0, flushes = 0;
  int unsigned invals = 0, fences = 0, kills_checked = 0;

  function automatic line_t line_of(logic [PaddrWidth-1:0] a);
    return a[PaddrWidth-1:LineOffsetWidth];
  endfunction

  function automatic logic [PaddrWidth-1:0] pool_addr(int set = -1, int tag = -1);
    logic [PaddrWidth-1:0] a;
    if (set < 0) set = $urandom() % IcacheSets;
    if (tag < 0) tag = $urandom() % PoolTags;
    a = {pool_tag[tag][LineAddrWidth-1:IcacheSetWidth], IcacheSetWidth'(set), 6'b0};
    a[5] = $urandom() % 2;
    return a;
  endfunction

  // A request: the low half-line and the next one, on another page when it crosses
  function automatic ic_req_t make_req(logic [PaddrWidth-1:0] lo);
    ic_req_t r;
    r.paddr_lo = lo;
    r.need_lo  = ($urandom() % 50) != 0;
    r.need_hi  = r.need_lo ? ($urandom() % 2) : 1'b0;
    r.paddr_hi = lo + HalfLineBytes;
    if (lo[11:5] == '1) r.paddr_hi = {pool_addr(0) [PaddrWidth-1:12], 12'h000};
    return r;
  endfunction

  function automatic bit resident_now(ic_req_t r);
    if (r.need_lo && !resident.exists(line_of(r.paddr_lo))) return 0;
    if (r.need_hi && !resident.exists(line_of(r.paddr_hi))) return 0;
    return 1;
  endfunction

  task automatic check_half(string name, bit need, logic [PaddrWidth-1:0] a, half_t d, bit err,
                            logic [IcacheWayWidth-1:0] way, int unsigned ver_at_accept);
    line_t line = line_of(a);
    if (!need) begin
      if (d != '0 || err) $fatal(1, "%s half not needed but data %h err %b", name, d, err);
      return;
    end
    if (err_line.exists(line)) begin
      if (!err) $fatal(1, "%s half of error line %h without err (cycle %0d)", name, line, cycle);
      errors_seen++;
      return;
    end
    if (err) $fatal(1, "%s half of line %h with err (cycle %0d)", name, line, cycle);
    // bytes of a line rewritten before this cycle come with a kill of the way they name
    if (d[31:0] < version(line) && !cur_fenced) begin
      bit seen = 0;
      for (int k = 0; k < 2; k++) begin
        if (kill_valid_o[k] && kill_set_o[k] == line[IcacheSetWidth-1:0] && kill_way_o[k] == way)
          seen = 1;
      end
      if (!seen)
        $fatal(
            1,
            "%s half of line %h is older than the line but its way %0d is not killed (cycle %0d)",
            name,
            line,
            way,
            cycle
        );
      kills_checked++;
    end
    if (d[31:0] < ver_at_accept || d[31:0] > version(line) || d != content(line, d[31:0], a[5]))
      $fatal(
          1,
          "%s half of line %h half %0d: got %h, expected version %0d to %0d (cycle %0d)",
          name,
          line,
          a[5],
          d,
          ver_at_accept,
          version(
              line
          ),
          cycle
      );
    // the line stays resident when nothing rewrote it while the request was open
    if (d[31:0] == version(line) && d[31:0] == ver_at_accept && track_resident) resident[line] = 1;
  endtask

  // Directed invalidations and fences
  bit chase_on = 0;
  line_t chase_line;
  int unsigned chase_raced = 0;
  bit force_inval = 0;
  line_t force_line;
  bit fence_when_waiting = 0;
  bit fence_raised = 0;
  int unsigned last_latency = 0;

  // Offers without a request. A waiting fill counts the cycles in which a request
  // may come and the port is ready, and takes the port after FillWaitCycles of them.
  int unsigned may_pct = 0;
  int unsigned may_run = 0;
  bit may_run_accepted[$];
  int unsigned steals = 0, steals_on_offers = 0;

  // Prefetch side: FTQ model, the bench's view of probes, and its checks
  typedef struct {
    logic [PageOffsetWidth-1:0] offset;
    int unsigned len;
    int unsigned final_len;
    trans_t trans;
  } pf_block_t;

  typedef struct {
    ftq_ptr_t ptr;
    int unsigned len;
    int unsigned due;
  } pf_final_t;

  line_t probe_history[$];
  // an invalidated line keeps its place among the last probes, marked cleared
  bit probe_cleared[$];
  bit pf_forbidden[line_t];
  pf_block_t pf_enq_wait[$];
  pf_final_t pf_finals[$];
  bit pf_enq_now, pf_final_now;
  ftq_ptr_t pf_keep_next;
  int unsigned pf_probes = 0, pf_issued = 0, pf_squashes = 0;
  int unsigned pf_steer_pct = 0, pf_squash_permille = 0, pf_push_pct = 0, pf_final_wait = 0;

  function automatic void pf_reset();
    ftq_steer = '0;
    ftq_tail = '0;
    ftq_count = 0;
    pf_squash = '0;
    pf_final_live = 1'b0;
    pf_final_ptr = '0;
    pf_final_len = '0;
    foreach (ftq_seen[i]) ftq_seen[i] = 1'b0;
    pf_enq_wait.delete();
    pf_finals.delete();
    probe_history.delete();
    probe_cleared.delete();
  endfunction

  // A block of len parcels at a physical address, with its translation. The
  // FTQ takes one block a cycle, and P3 sends the final length from the next
  // cycle on.
  function automatic bit push_block(logic [PaddrWidth-1:0] pa, int unsigned len, bit deny0 = 0,
                                    bit deny1 = 0, bit fault = 0, int final_len = -1);
    pf_block_t b;
    trans_t t;
    t = '0;
    t.ppn0 = pa[PaddrWidth-1:PageOffsetWidth];
    t.fault0 = fault ? FaultPage : FaultNone;
    t.crosses = 32'(pa[11:0]) + 2 * BlockParcels + ParcelBytes > 4096;
    // The second page is a pool page, as for a demand request. The next page
    // up would put a line outside the pool into set 0 and evict a pool line.
    if (t.crosses) t.ppn1 = pool_tag[0][LineAddrWidth-1:IcacheSetWidth];
    t.pmp_deny0 = deny0;
    t.pmp_deny1 = deny1;
    b.offset = pa[PageOffsetWidth-1:0];
    b.len = len;
    b.final_len = final_len < 0 ? len : final_len;
    b.trans = t;
    pf_enq_wait.push_back(b);
    // lines that the translation forbids are never probed
    if (fault || deny0) pf_forbidden[line_of(pa)] = 1;
    if (fault || deny1) pf_forbidden[t.crosses ? {t.ppn1, IcacheSetWidth'(0)} : line_of(pa)+1] = 1;
    return 1;
  endfunction

  function automatic void steer_one();
    if (ftq_count == 0) return;
    ftq_steer = ftq_inc(ftq_steer);
    ftq_count--;
  endfunction

  // random blocks over the pool, steer moving on, and squashes
  function automatic void pf_drive();
    pf_squash = '0;
    if (($urandom() % 100) < pf_push_pct) begin
      int unsigned len = 1 + $urandom() % 16;
      void'(push_block(
          pool_addr(), len, 0, 0, 0, ($urandom() % 4 == 0) ? 1 + $urandom() % 16 : len
      ));
    end
    if (($urandom() % 100) < pf_steer_pct) steer_one();
    pf_enq_now = pf_enq_wait.size() > 0;
    if (($urandom() % 1000) < pf_squash_permille && ftq_count > 0) begin
      int unsigned keep = $urandom() % ftq_count;
      ftq_ptr_t keep_ptr = ftq_steer;
      pf_squash.valid = 1'b1;
      pf_squash.all   = $urandom() % 2;
      repeat (keep) keep_ptr = ftq_inc(keep_ptr);
      pf_squash.keep_ptr = keep_ptr;
      pf_keep_next = ftq_inc(keep_ptr);
      pf_squashes++;
    end
    pf_final_now  = pf_finals.size() > 0 && pf_finals[0].due <= cycle;
    pf_final_ptr  = pf_final_now ? pf_finals[0].ptr : '0;
    pf_final_len  = pf_final_now ? BlockLenWidth'(pf_finals[0].len) : '0;
    pf_final_live = pf_final_now && ftq_younger(ftq_tail, pf_final_ptr);
  endfunction

  // FTQ updates at the end of a cycle: a squash moves the tail back and beats an
  // enqueue, and a final record for a squashed block is dropped.
  function automatic void pf_update();
    if (pf_final_now) begin
      if (ftq_younger(
              ftq_tail, pf_final_ptr
          ) && !(pf_squash.valid && ftq_younger(
              pf_final_ptr, pf_squash.keep_ptr
          ))) begin
        ftq_len[pf_final_ptr.idx]  = pf_final_len;
        ftq_seen[pf_final_ptr.idx] = 1'b1;
      end
      void'(pf_finals.pop_front());
    end
    if (pf_squash.valid) begin
      ftq_tail  = pf_keep_next;
      ftq_count = 0;
      for (ftq_ptr_t p = ftq_steer; p != ftq_tail; p = ftq_inc(p)) ftq_count++;
      while (pf_finals.size() > 0 && !ftq_younger(
          ftq_tail, pf_finals[$].ptr
      ))
      void'(pf_finals.pop_back());
    end else if (pf_enq_now) begin
      pf_block_t b = pf_enq_wait.pop_front();
      // the oldest block is steered away when the queue is full
      if (ftq_count >= FtqDepth) steer_one();
      ftq_offset[ftq_tail.idx] = b.offset;
      ftq_len[ftq_tail.idx] = BlockLenWidth'(b.len);
      ftq_trans[ftq_tail.idx] = b.trans;
      ftq_seen[ftq_tail.idx] = 1'b0;
      pf_finals.push_back('{ptr: ftq_tail, len: b.final_len,
                          due: cycle + 2 + $urandom() % (pf_final_wait + 1)});
      ftq_tail = ftq_inc(ftq_tail);
      ftq_count++;
    end
  endfunction

  // checks of the probe port, after the inputs settle
  function automatic void pf_check();
    if (pf_valid_i && pf_ready_o) begin
      line_t line = pf_line_i;
      for (int i = 0; i < probe_history.size(); i++) begin
        if (probe_history[i] == line && !probe_cleared[i])
          $fatal(1, "line %h probed again within %0d probes (cycle %0d)", line, RecentLines, cycle);
      end
      if (pf_forbidden.exists(line)) $fatal(1, "forbidden line %h probed (cycle %0d)", line, cycle);
      probe_history.push_back(line);
      probe_cleared.push_back(1'b0);
      if (probe_history.size() > RecentLines) begin
        void'(probe_history.pop_front());
        void'(probe_cleared.pop_front());
      end
      pf_probes++;
      if (pf_issue_o) begin
        if (track_resident && resident.exists(line))
          $fatal(1, "prefetch read for resident line %h (cycle %0d)", line, cycle);
        if (line_outstanding(line))
          $fatal(1, "prefetch read for line %h in flight (cycle %0d)", line, cycle);
        pf_issued++;
      end
    end
    if (pf_issue_o && !(pf_valid_i && pf_ready_o))
      $fatal(1, "issue without a probe (cycle %0d)", cycle);
    if (pf_valid_i && inval_valid_i && pf_ready_o)
      $fatal(1, "probe taken in an invalidation cycle (cycle %0d)", cycle);
    if ((pf_squash.valid && pf_squash.all) || !pf_enable || fencei_i) begin
      probe_history.delete();
      probe_cleared.delete();
    end
    if (inval_valid_i && inval_ready_o) begin
      foreach (probe_history[i]) if (probe_history[i] == line_of(inval_addr_i)) probe_cleared[i] = 1'b1;
    end
  endfunction

  // Cycle: drive at the falling edge, check after the inputs settle, update at the rising edge
  task automatic tick(bit want_new, ic_req_t next_req);
    bit do_inval, do_fence, handshake;
    logic [PaddrWidth-1:0] ia;
    fetch_flush_i = 1'b0;
    inval_valid_i = 1'b0;
    fencei_i = 1'b0;
    axi_drive();
    if (req_state == ReqIdle && want_new) begin
      cur = next_req;
      req_state = ReqPresent;
    end
    fetch_req_valid_i = req_state == ReqPresent;
    fetch_may_valid_i = fetch_req_valid_i || (($urandom() % 100) < may_pct);
    fetch_req_i = req_state == ReqPresent ? cur : '0;

    // invalidate a pool line, often one with a fill on the way
    do_inval = ($urandom() % 100) < inval_pct;
    if (do_inval) begin
      ia = pool_addr();
      if ($urandom() % 2) foreach (os_valid[i]) if (os_valid[i]) ia = {os_line[i], 6'h11};
    end
    // a chased line is invalidated once during every one of its fills
    if (chase_on && inval_ready_o && line_outstanding(
            chase_line
        ) && chase_raced < line_ar_count[chase_line]) begin
      do_inval = 1;
      ia = {chase_line, 6'h2C};
      chase_raced++;
    end
    if (force_inval && inval_ready_o) begin
      do_inval = 1;
      ia = {force_line, 6'h04};
      force_inval = 0;
    end
    inval_valid_i = do_inval;
    inval_addr_i = do_inval ? ia : '0;
    do_fence = ($urandom() % 1000) < fence_permille;
    if (fence_when_waiting && req_state == ReqWait && line_outstanding(line_of(cur.paddr_lo))) begin
      do_fence = 1;
      fence_when_waiting = 0;
      fence_raised = 1;
    end
    fencei_i = do_fence;
    pf_drive();
    #1;

    // Outside reset, ready is low only while a request waits or in the cycle a fill
    // takes from fetch, which follows FillWaitCycles cycles that could have taken a
    // request. A response cycle counts as one, because a response that repeats a
    // kill holds the fill too.
    if (rst_ni && cycle > released_at + 1 && !fetch_req_ready_o &&
        !(req_state == ReqWait && !fetch_resp_valid_o)) begin
      if (may_run < cu_icache_pkg::FillWaitCycles)
        $fatal(
            1, "ready low after %0d cycles that a fill could wait on (cycle %0d)", may_run, cycle
        );
      steals++;
      if (!(1 inside {may_run_accepted})) steals_on_offers++;
    end
    if (rst_ni && ((fetch_may_valid_i && fetch_req_ready_o) || fetch_resp_valid_o)) begin
      may_run++;
      may_run_accepted.push_back(fetch_req_valid_i && fetch_req_ready_o);
      if (may_run_accepted.size() > cu_icache_pkg::FillWaitCycles)
        void'(may_run_accepted.pop_front());
    end else begin
      may_run = 0;
      may_run_accepted.delete();
    end

    if (rst_ni && cycle > released_at + 1 && !inval_ready_o && !fetch_resp_valid_o)
      $fatal(1, "inval_ready low outside a response (cycle %0d)", cycle);
    if (fetch_resp_valid_o) begin
      if (req_state != ReqWait) $fatal(1, "response without an open request (cycle %0d)", cycle);
      check_half("low", cur.need_lo, cur.paddr_lo, fetch_resp_o.data_lo, fetch_resp_o.err_lo,
                 fetch_resp_o.way_lo, cur_ver_lo);
      check_half("high", cur.need_hi, cur.paddr_hi, fetch_resp_o.data_hi, fetch_resp_o.err_hi,
                 fetch_resp_o.way_hi, cur_ver_hi);
      req_state = ReqIdle;
      done_requests++;
      last_latency = cycle - cur_accept_cycle;
    end else if (req_state == ReqWait) begin
      if (cur_must_hit && cycle == cur_accept_cycle + 1)
        $fatal(
            1,
            "resident lines %h %h missed (cycle %0d)",
            line_of(
                cur.paddr_lo
            ),
            line_of(
                cur.paddr_hi
            ),
            cycle
        );
      if (fetch_req_ready_o) $fatal(1, "ready while a request waits (cycle %0d)", cycle);
      if (cycle > cur_accept_cycle + RequestTimeout)
        $fatal(1, "request open for %0d cycles", RequestTimeout);
      // the requester flushes only in a cycle without a response
      if (($urandom() % 1000) < flush_pct) begin
        fetch_flush_i = 1'b1;
        req_state = ReqIdle;
        flushes++;
      end
    end
    handshake = fetch_req_valid_i && fetch_req_ready_o;
    if (handshake) begin
      cur_ver_lo   = version(line_of(cur.paddr_lo));
      cur_ver_hi   = version(line_of(cur.paddr_hi));
      cur_must_hit = track_resident && resident_now(cur) && !do_fence;
      cur_fenced   = do_fence;
      hits_checked += cur_must_hit;
      cur_accept_cycle = cycle;
    end

    // a flush drawn above can let a waiting probe go, so the probe is counted
    // after the last input change of the cycle
    #1;
    pf_check();

    @(posedge clk_i);
    axi_sample();
    if (handshake) req_state = ReqWait;
    if (do_inval && inval_ready_o) begin
      line_t l = line_of(ia);
      line_ver[l] = (line_ver.exists(l) ? line_ver[l] : 0) + 1;
      resident.delete(l);
      invals++;
    end
    if (do_fence) begin
      epoch++;
      if (req_state == ReqWait) cur_fenced = 1;
      resident.delete();
      fences++;
      // the waiting demand must not take its fill and has to send the line again
      if (fence_raised) begin
        cur_ver_lo   = version(line_of(cur.paddr_lo));
        fence_raised = 0;
      end
    end
    @(negedge clk_i);
    // the FTQ model changes away from the clock edge, like every other input
    pf_update();
  endtask

  task automatic idle();
    fetch_req_valid_i = 1'b0;
    fetch_may_valid_i = 1'b0;
    fetch_req_i = '0;
    fetch_flush_i = 1'b0;
    inval_valid_i = 1'b0;
    inval_addr_i = '0;
    fencei_i = 1'b0;
    pf_enable = 1'b1;
    pf_reset();
    m_axi_arready_i = 1'b0;
    m_axi_rvalid_i = 1'b0;
    m_axi_r_i = '0;
  endtask

  task automatic do_reset(int unsigned cycles = 3);
    idle();
    @(negedge clk_i);
    #1 rst_ni = 1'b0;
    foreach (os_valid[i]) os_valid[i] = 0;
    pf_reset();
    r_id = -1;
    req_state = ReqIdle;
    resident.delete();
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
    released_at = cycle;
  endtask

  // Run one request to its response, with the knobs as set
  task automatic request(ic_req_t r);
    tick(1, r);
    while (req_state != ReqIdle) tick(0, r);
  endtask

  task automatic idle_cycles(int unsigned n);
    ic_req_t none = '0;
    repeat (n) tick(0, none);
  endtask

  // Requests that are flushed after their handshake, leaving their misses in flight
  task automatic flushed_request(ic_req_t r);
    int unsigned saved = flush_pct;
    int unsigned waited = 0;
    tick(1, r);
    while (req_state == ReqPresent) tick(0, r);
    // flush once the miss is on the AXI side
    while (req_state == ReqWait && waited < 12 && !(r.need_lo && line_outstanding(
        line_of(r.paddr_lo)
    ))) begin
      tick(0, r);
      waited++;
    end
    flush_pct = 1000;
    while (req_state != ReqIdle) tick(0, r);
    flush_pct = saved;
  endtask

  // Design review case: back-to-back fills into one set from out-of-order responses
  task automatic case_tag_fill();
    int set = 5;
    ic_req_t r;
    hold_r  = 1;
    lat_min = 1;
    lat_max = 1;
    for (int t = 0; t < PoolTags; t++) begin
      r = '0;
      r.paddr_lo = pool_addr(set, t);
      r.need_lo = 1'b1;
      flushed_request(r);
    end
    while (outstanding() < PoolTags) idle_cycles(1);
    // all eight lines come back now, beats shuffled across ids
    hold_r = 0;
    r_pct  = 100;
    while (outstanding() > 0) idle_cycles(1);
    idle_cycles(20);
    for (int pass = 0; pass < 2; pass++) begin
      for (int t = 0; t < PoolTags; t++) begin
        r = '0;
        r.paddr_lo = pool_addr(set, t);
        r.need_lo = 1'b1;
        request(r);
      end
    end
    lat_max = 20;
    r_pct   = 80;
  endtask

  // Both halves in one line, in adjacent lines of two sets, and across a page
  task automatic case_spans();
    ic_req_t r;
    for (int i = 0; i < 40; i++) begin
      r.paddr_lo = pool_addr(i % IcacheSets, i % PoolTags);
      r.paddr_lo[5] = i % 2;
      if (i % 5 == 0) r.paddr_lo[11:5] = '1;
      r = make_req(r.paddr_lo);
      r.need_lo = 1'b1;
      r.need_hi = 1'b1;
      request(r);
      request(r);
    end
  endtask

  // Lines missed by flushed requests merge with the requests that follow
  task automatic case_merge();
    ic_req_t r;
    lat_min = 40;
    lat_max = 60;
    for (int i = 0; i < 20; i++) begin
      r = make_req(pool_addr(20 + i % 4, i % PoolTags));
      r.need_lo = 1'b1;
      if (i % 2) flushed_request(r);
      else request(r);
    end
    lat_min = 2;
    lat_max = 20;
  endtask

  // Sixteen misses in flight from flushed requests, then fence.i
  task automatic case_fence_outstanding();
    ic_req_t r;
    hold_r = 1;
    for (int i = 0; i < 20; i++) begin
      r = '0;
      r.paddr_lo = pool_addr(30 + i % 10, i % PoolTags);
      r.need_lo = 1'b1;
      flushed_request(r);
    end
    idle_cycles(10);
    fence_permille = 1000;
    idle_cycles(1);
    fence_permille = 0;
    hold_r = 0;
    while (outstanding() > 0) idle_cycles(1);
    for (int i = 0; i < 20; i++) begin
      r = '0;
      r.paddr_lo = pool_addr(30 + i % 10, i % PoolTags);
      r.need_lo = 1'b1;
      request(r);
    end
  endtask

  task automatic drain();
    while (outstanding() > 0) idle_cycles(1);
    idle_cycles(20);
  endtask

  function automatic logic [PaddrWidth-1:0] line_addr(int set, int tag);
    logic [PaddrWidth-1:0] a = pool_addr(set, tag);
    a[5:0] = '0;
    return a;
  endfunction

  // lines that the directed cases need absent are invalidated first
  task automatic clear_lines(int first_set, int last_set, int tag);
    for (int s = first_set; s <= last_set; s++) begin
      force_inval = 1;
      force_line  = line_of(line_addr(s, tag));
      idle_cycles(1);
    end
    idle_cycles(2);
  endtask

  // a request for the low half of one line, which must hit in one cycle
  task automatic request_hit(logic [PaddrWidth-1:0] a);
    ic_req_t r = '0;
    r.paddr_lo = a;
    r.need_lo  = 1'b1;
    request(r);
    if (last_latency != 1)
      $fatal(1, "line %h took %0d cycles, expected a hit", line_of(a), last_latency);
  endtask

  // Present, in-flight, recently probed, denied and faulting lines issue no read
  task automatic case_prefetch_filter();
    int unsigned ar_before, probes_before;
    ic_req_t r;
    drain();
    // present
    for (int s = 40; s < 44; s++) request_hit_or_fill(line_addr(s, 0));
    ar_before = ar_count;
    for (int s = 40; s < 44; s++) void'(push_block(line_addr(s, 0) + 48'h8, 8));
    idle_cycles(30);
    if (ar_count != ar_before) $fatal(1, "prefetch read a present line");
    // in flight on a demand miss
    clear_lines(44, 57, 0);
    clear_lines(44, 57, 1);
    hold_r = 1;
    r = '0;
    r.paddr_lo = line_addr(44, 0);
    r.need_lo = 1'b1;
    flushed_request(r);
    ar_before = ar_count;
    void'(push_block(line_addr(44, 0), 4));
    idle_cycles(30);
    if (ar_count != ar_before) $fatal(1, "prefetch read a line in flight");
    hold_r = 0;
    drain();
    // new lines are read once, and the same blocks again find them recently probed
    ar_before = ar_count;
    for (int s = 45; s < 49; s++) void'(push_block(line_addr(s, 1), 16));
    idle_cycles(40);
    if (ar_count != ar_before + 4)
      $fatal(1, "%0d prefetch reads, expected 4", ar_count - ar_before);
    probes_before = pf_probes;
    for (int s = 45; s < 49; s++) void'(push_block(line_addr(s, 1) + 48'h10, 8));
    idle_cycles(30);
    if (pf_probes != probes_before) $fatal(1, "recently probed lines were probed again");
    for (int s = 45; s < 49; s++) request_hit(line_addr(s, 1));
    // a block into the next line takes both lines, unless the second is denied
    ar_before = ar_count;
    void'(push_block(line_addr(50, 1) + 48'h30, 16));
    idle_cycles(40);
    if (ar_count != ar_before + 2)
      $fatal(1, "a block over two lines read %0d", ar_count - ar_before);
    ar_before = ar_count;
    void'(push_block(line_addr(52, 1) + 48'h30, 16, 0, 1));
    void'(push_block(line_addr(54, 1), 8, 1, 0));
    void'(push_block(line_addr(56, 1), 8, 0, 0, 1));
    idle_cycles(40);
    if (ar_count != ar_before + 1) $fatal(1, "denied or faulting lines were read");
    drain();
    pf_forbidden.delete();
  endtask

  task automatic request_hit_or_fill(logic [PaddrWidth-1:0] a);
    ic_req_t r = '0;
    r.paddr_lo = a;
    r.need_lo  = 1'b1;
    request(r);
    request_hit(a);
  endtask

  // Prefetches stop with four MSHRs free, which demand misses can still take
  task automatic case_prefetch_reserve();
    ic_req_t r;
    drain();
    clear_lines(0, 19, 2);
    clear_lines(0, 3, 3);
    hold_r = 1;
    for (int s = 0; s < 20; s++) void'(push_block(line_addr(s, 2), 8));
    idle_cycles(80);
    if (outstanding() != NumMshrs - 4)
      $fatal(1, "%0d reads out on prefetch, expected %0d", outstanding(), NumMshrs - 4);
    for (int s = 0; s < 4; s++) begin
      r = '0;
      r.paddr_lo = line_addr(s, 3);
      r.need_lo = 1'b1;
      flushed_request(r);
    end
    idle_cycles(10);
    if (outstanding() != NumMshrs) $fatal(1, "demand misses could not use the last four MSHRs");
    hold_r = 0;
    drain();
    idle_cycles(60);
    drain();
    for (int s = 0; s < 20; s++) request_hit(line_addr(s, 2));
  endtask

  // An invalidation races a prefetch fill at every point: the stale line is
  // never installed, so the next demand reads the new version
  task automatic case_prefetch_inval_race();
    drain();
    for (int k = 0; k < 40; k++) begin
      line_t line = line_of(line_addr(k % IcacheSets, 4 + k / IcacheSets));
      int unsigned delay = $urandom() % 8;
      clear_lines(k % IcacheSets, k % IcacheSets, 4 + k / IcacheSets);
      hold_r = 1;
      void'(push_block({line, 6'h0}, 8));
      while (!line_outstanding(line)) idle_cycles(1);
      if (k % 4 != 0) begin
        hold_r = 0;
        idle_cycles(delay);
      end
      force_inval = 1;
      force_line  = line;
      idle_cycles(1);
      hold_r = 0;
      drain();
      begin
        ic_req_t r = '0;
        r.paddr_lo = {line, 6'h20};
        r.need_lo  = 1'b1;
        request(r);
      end
    end
  endtask

  // The walk takes a block's lines from its final length, whether P3 makes the
  // block longer or shorter than the guess in the entry
  task automatic case_prefetch_final();
    int unsigned ar_before;
    drain();
    clear_lines(56, 63, 6);
    pf_final_wait = 6;
    ar_before = ar_count;
    void'(push_block(line_addr(56, 6) + 48'h30, 4, 0, 0, 0, 16));
    idle_cycles(40);
    if (ar_count != ar_before + 2)
      $fatal(1, "a block made longer by P3 read %0d lines, expected 2", ar_count - ar_before);
    ar_before = ar_count;
    void'(push_block(line_addr(60, 6) + 48'h30, 16, 0, 0, 0, 4));
    idle_cycles(40);
    if (ar_count != ar_before + 1)
      $fatal(1, "a block made shorter by P3 read %0d lines, expected 1", ar_count - ar_before);
    pf_final_wait = 0;
    drain();
  endtask

  // fence.i forgets every recently probed line, and an invalidation the line it names
  task automatic case_prefetch_forget();
    int unsigned ar_before, probes_before;
    drain();
    for (int s = 0; s < 4; s++) request_hit_or_fill(line_addr(s, 7));
    for (int s = 0; s < 4; s++) void'(push_block(line_addr(s, 7), 8));
    idle_cycles(30);
    probes_before = pf_probes;
    for (int s = 0; s < 4; s++) void'(push_block(line_addr(s, 7) + 48'h8, 8));
    idle_cycles(30);
    if (pf_probes != probes_before) $fatal(1, "recently probed lines were probed again");
    fence_permille = 1000;
    idle_cycles(1);
    fence_permille = 0;
    ar_before = ar_count;
    for (int s = 0; s < 4; s++) void'(push_block(line_addr(s, 7) + 48'h10, 8));
    idle_cycles(40);
    if (ar_count != ar_before + 4)
      $fatal(1, "%0d lines read again after fence.i, expected 4", ar_count - ar_before);
    drain();
    force_inval = 1;
    force_line  = line_of(line_addr(1, 7));
    idle_cycles(2);
    ar_before = ar_count;
    for (int s = 0; s < 4; s++) void'(push_block(line_addr(s, 7) + 48'h18, 8));
    idle_cycles(40);
    if (ar_count != ar_before + 1)
      $fatal(1, "%0d lines read after one invalidation, expected 1", ar_count - ar_before);
    drain();
  endtask

  // A line invalidated during each of its fills still reaches the waiting
  // demand, which takes the stale fill once; after fence.i it sends again
  task automatic case_inval_every_fill();
    ic_req_t r;
    drain();
    clear_lines(8, 51, 5);
    for (int k = 0; k < 24; k++) begin
      line_t line = line_of(line_addr(k + 8, 5));
      int unsigned ars_before = line_ar_count.exists(line) ? line_ar_count[line] : 0;
      r = '0;
      r.paddr_lo = {line, 6'h0};
      r.paddr_lo[5] = k % 2;
      r.need_lo = 1'b1;
      chase_on = 1;
      chase_line = line;
      chase_raced = ars_before;
      lat_min = 10;
      lat_max = 30;
      // every third line first leaves a flushed request behind, whose MSHR goes stale
      if (k % 3 == 0) flushed_request(r);
      request(r);
      chase_on = 0;
      if (k % 3 != 0 && line_ar_count[line] != ars_before + 1)
        $fatal(1, "line %h read %0d times for one demand", line, line_ar_count[line] - ars_before);
    end
    for (int k = 0; k < 12; k++) begin
      line_t line = line_of(line_addr(k + 40, 5));
      int unsigned ars_before = line_ar_count.exists(line) ? line_ar_count[line] : 0;
      r = '0;
      r.paddr_lo = {line, 6'h0};
      r.need_lo = 1'b1;
      fence_when_waiting = 1;
      request(r);
      fence_when_waiting = 0;
      if (line_ar_count[line] != ars_before + 2)
        $fatal(1, "line %h read %0d times around fence.i", line, line_ar_count[line] - ars_before);
    end
    lat_min = 2;
    lat_max = 20;
    drain();
  endtask

  // Prefetch fills while the fast path is offered a block in every cycle: each fill
  // waits FillWaitCycles cycles, takes the port from fetch and is installed
  task automatic case_fill_waits_on_offers();
    int unsigned steals_before, ar_before;
    drain();
    clear_lines(16, 23, 7);
    steals_before = steals_on_offers;
    ar_before = ar_count;
    may_pct = 100;
    for (int s = 16; s < 24; s++) void'(push_block(line_addr(s, 7), 8));
    idle_cycles(40);
    drain();
    idle_cycles(60);
    may_pct = 0;
    if (ar_count != ar_before + 8)
      $fatal(1, "%0d prefetch reads, expected 8", ar_count - ar_before);
    if (steals_on_offers < steals_before + 8)
      $fatal(
          1,
          "%0d fills took the port from offers alone, expected 8",
          steals_on_offers - steals_before
      );
    for (int s = 16; s < 24; s++) request_hit(line_addr(s, 7));
  endtask

  // Random requests over the pool, with flushes, invalidations, fence.i and errors
  task automatic random_phase(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      if (i % 300 == 0) begin
        lat_min = 1 + $urandom() % 5;
        lat_max = lat_min + $urandom() % 60;
        arready_pct = 20 + $urandom() % 81;
        r_pct = 20 + $urandom() % 81;
        flush_pct = $urandom() % 60;
        inval_pct = $urandom() % 8;
        fence_permille = $urandom() % 4;
        pf_push_pct = $urandom() % 80;
        pf_steer_pct = 20 + $urandom() % 60;
        pf_squash_permille = $urandom() % 30;
        pf_final_wait = $urandom() % 5;
        pf_enable = ($urandom() % 6) != 0;
        may_pct = $urandom() % 60;
      end
      request(make_req(pool_addr()));
    end
    flush_pct = 0;
    inval_pct = 0;
    fence_permille = 0;
    pf_push_pct = 0;
    pf_squash_permille = 0;
    pf_final_wait = 0;
    pf_enable = 1'b1;
    may_pct = 0;
  endtask

  initial begin
    int unsigned seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    for (int t = 0; t < PoolTags; t++) pool_tag[t] = {$urandom(), $urandom()} & ~line_t'(0) >> 1;
    // two lines of the pool answer with an AXI error
    err_line[line_of(pool_addr(7, 1))]  = 1;
    err_line[line_of(pool_addr(50, 6))] = 1;
    idle();
    do_reset();
    // request in the first cycle after reset
    begin
      // assigned after seeding, because an initializer runs at time zero
      ic_req_t r;
      r = make_req(pool_addr(3, 3));
      r.need_lo = 1'b1;
      request(r);
      request(r);
    end
    $display("%0t case_tag_fill", $time);
    case_tag_fill();
    $display("%0t case_spans", $time);
    case_spans();
    $display("%0t case_merge", $time);
    case_merge();
    $display("%0t case_fence_outstanding", $time);
    case_fence_outstanding();
    $display("%0t case_prefetch_filter", $time);
    case_prefetch_filter();
    $display("%0t case_prefetch_reserve", $time);
    case_prefetch_reserve();
    $display("%0t case_prefetch_inval_race", $time);
    case_prefetch_inval_race();
    $display("%0t case_inval_every_fill", $time);
    case_inval_every_fill();
    $display("%0t case_prefetch_final", $time);
    case_prefetch_final();
    $display("%0t case_prefetch_forget", $time);
    case_prefetch_forget();
    $display("%0t case_fill_waits_on_offers", $time);
    case_fill_waits_on_offers();
    random_phase(RandomRequests / 2);
    // reset in the middle of traffic, then a request at once
    fork
      begin
        flush_pct = 0;
        inval_pct = 2;
        repeat (2000) begin
          if (req_state == ReqIdle) tick(1, make_req(pool_addr()));
          else tick(0, '0);
          if (outstanding() > 3) break;
        end
      end
    join
    do_reset(2);
    inval_pct = 0;
    request(make_req(pool_addr()));
    random_phase(RandomRequests / 2);
    // more tags than ways in a few sets, so lines are evicted
    track_resident = 0;
    resident.delete();
    for (int i = 0; i < 600; i++)
    request(make_req({12'($urandom() % 64), pool_addr(i % 3) [35:0]}));
    $display("requests %0d, hits checked %0d, errors %0d, flushes %0d, invals %0d, fences %0d",
             done_requests, hits_checked, errors_seen, flushes, invals, fences);
    $display("responses with a repeated kill %0d", kills_checked);
    if (kills_checked == 0) $fatal(1, "no response repeated a kill");
    $display("most outstanding %0d", max_outstanding);
    $display("fills that took the port %0d, on offers alone %0d", steals, steals_on_offers);
    $display("prefetch: %0d probes, %0d reads, %0d squashes", pf_probes, pf_issued, pf_squashes);
    $display("TEST PASSED");
    $finish;
  end

endmodule
