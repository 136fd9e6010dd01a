// Unit testbench of the instruction TLB with a page walker model
module cu_tb_itlb;
  import cu_pkg::*;

  localparam int unsigned DefaultSeed = 32'd53;
  localparam int unsigned RandomRequests = 8000;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned RequestTimeout = 500;
  // an access waits one cycle after reset and none otherwise
  localparam int unsigned CsrWaitCycles = 2;
  localparam logic [16:0] GlobalKey = 17'h1_0000;

  typedef logic [VpnWidth-1:0] vpn_t;

  typedef struct packed {
    fault_e fault;
    logic [PpnWidth-1:0] ppn;
  } page_result_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic req_valid_i;
  itlb_req_t req_i;
  logic resp_valid_o;
  trans_t resp_o;
  logic flush_i;
  satp_t satp_i;
  priv_e priv_i;
  logic sfence_valid_i;
  sfence_t sfence_i;
  logic ptw_req_valid_o;
  logic ptw_req_ready_i;
  ptw_req_t ptw_req_o;
  logic ptw_resp_valid_i;
  ptw_resp_t ptw_resp_i;
  pmp_cfg_t [PmpEntries-1:0] pmp_cfg_i;
  logic [PmpEntries-1:0][PmpAddrWidth-1:0] pmp_addr_i;
  logic ev_miss_o;
  logic ev_pmp_deny_o;

  cu_itlb dut (.*);

  // The register unit holds the PMP shadows that the ITLB checks with.
  logic csr_valid_i = 1'b0;
  logic csr_ready_o;
  csr_req_t csr_i = '0;
  logic csr_resp_valid_o;
  csr_resp_t csr_resp_o;
  logic csr_fire_q = 1'b0;
  satp_t csr_satp;
  priv_e csr_priv;
  ctrl_t csr_ctrl;

  cu_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .csr_valid_i     (csr_valid_i),
      .csr_ready_o     (csr_ready_o),
      .csr_i           (csr_i),
      .csr_resp_valid_o(csr_resp_valid_o),
      .csr_resp_o      (csr_resp_o),
      .priv_valid_i    (1'b0),
      .priv_i          (PrivM),
      .satp_o          (csr_satp),
      .priv_o          (csr_priv),
      .ctrl_o          (csr_ctrl),
      .pmp_cfg_o       (pmp_cfg_i),
      .pmp_addr_o      (pmp_addr_i),
      .event_inc_i     ('0)
  );

  always @(posedge clk_i) csr_fire_q <= csr_valid_i && csr_ready_o;

  // PMP reference: shadows with the lock rules, and the line check written
  // from the privileged architecture as byte ranges at a 64-byte grain
  logic [7:0] ref_cfg[PmpEntries];
  logic [PmpAddrWidth-1:0] ref_addr[PmpEntries];
  int unsigned pmp_denied = 0, pmp_checked = 0;

  // NA4 is not selectable at this grain, so a write of it stores OFF
  function automatic logic [7:0] ref_cfg_stored(logic [7:0] value);
    logic [7:0] stored = value & 8'h9F;
    if (stored[4:3] == 2'(PmpNa4)) stored[4:3] = 2'(PmpOff);
    return stored;
  endfunction

  // the read value, which is also what fetch is checked against
  function automatic logic [PmpAddrWidth-1:0] ref_addr_view(int i);
    if (ref_cfg[i][4:3] == 2'(PmpNapot)) return ref_addr[i] | PmpAddrWidth'(4'h7);
    return ref_addr[i] & ~PmpAddrWidth'(4'hF);
  endfunction

  function automatic void ref_pmp_reset();
    foreach (ref_cfg[i]) ref_cfg[i] = '0;
    foreach (ref_addr[i]) ref_addr[i] = '0;
  endfunction

  function automatic bit ref_addr_locked(int i);
    if (ref_cfg[i][7]) return 1;
    return i + 1 < PmpEntries && ref_cfg[i+1][7] && ref_cfg[i+1][4:3] == 2'd1;
  endfunction

  function automatic bit ref_line_denied(logic [LineAddrWidth-1:0] line, priv_e priv);
    longint unsigned base = longint'(line) << 6;
    for (int i = 0; i < PmpEntries; i++) begin
      longint unsigned lo, hi, size;
      logic [PmpAddrWidth-1:0] view = ref_addr_view(i);
      bit hit = 0;
      int ones = 0;
      case (ref_cfg[i][4:3])
        2'd1: begin
          lo  = i == 0 ? 0 : (longint'(ref_addr_view(i - 1)) << 2) & ~longint'(63);
          hi  = (longint'(view) << 2) & ~longint'(63);
          hit = base >= lo && base < hi;
        end
        // the read value ends in at least three ones, so a line or more
        2'd3: begin
          while (ones < PmpAddrWidth && view[ones]) ones++;
          size = 64'd1 << (ones + 3);
          lo   = (longint'(view) << 2) & ~(size - 1);
          hit  = base >= lo && base - lo < size;
        end
        default: hit = 0;
      endcase
      if (hit) return (priv == PrivM && !ref_cfg[i][7]) ? 0 : !ref_cfg[i][2];
    end
    return priv != PrivM;
  endfunction

  // one register access through the port, its answer checked against the reference
  task automatic csr_access(bit write, logic [CsrAddrWidth-1:0] addr, logic [Xlen-1:0] data);
    logic [Xlen-1:0] want;
    int unsigned waited = 0;
    want = '0;
    if (addr == CsrPmpcfg0 || addr == CsrPmpcfg2) begin
      int first = addr == CsrPmpcfg2 ? 8 : 0;
      for (int b = 0; b < 8; b++) begin
        if (write && !ref_cfg[first+b][7]) ref_cfg[first+b] = ref_cfg_stored(data[b*8+:8]);
        if (!write) want[b*8+:8] = ref_cfg[first+b];
      end
    end else begin
      int i = int'(addr[3:0]);
      if (write && !ref_addr_locked(i)) ref_addr[i] = data[PmpAddrWidth-1:0];
      if (!write) want = Xlen'(ref_addr_view(i));
    end
    csr_valid_i = 1'b1;
    csr_i.addr  = addr;
    csr_i.write = write;
    csr_i.wdata = data;
    tick(0, '0);
    while (!csr_fire_q) begin
      if (csr_resp_valid_o) $fatal(1, "register response without an access (cycle %0d)", cycle);
      waited++;
      if (waited > CsrWaitCycles)
        $fatal(1, "access of %h not taken in %0d cycles (cycle %0d)", addr, waited, cycle);
      tick(0, '0);
    end
    csr_valid_i = 1'b0;
    csr_i = '0;
    if (!csr_resp_valid_o || csr_resp_o.error || csr_resp_o.rdata != want)
      $fatal(
          1,
          "%s %h: valid %b error %b data %h, want %h (cycle %0d)",
          write ? "write" : "read",
          addr,
          csr_resp_valid_o,
          csr_resp_o.error,
          csr_resp_o.rdata,
          want,
          cycle
      );
  endtask

  task automatic pmp_set(int i, logic [7:0] cfg, logic [PmpAddrWidth-1:0] addr);
    logic [Xlen-1:0] word;
    csr_access(1, CsrPmpaddrBase + 12'(i), Xlen'(addr) | ({Xlen{1'b1}} << PmpAddrWidth));
    word = '0;
    for (int b = 0; b < 8; b++) word[b*8+:8] = ref_cfg[(i/8)*8+b];
    word[(i%8)*8+:8] = cfg;
    csr_access(1, i < 8 ? CsrPmpcfg0 : CsrPmpcfg2, word);
  endtask

  // a new mode on the stored address, which is read back
  task automatic pmp_set_mode(int i, logic [7:0] cfg);
    logic [Xlen-1:0] word = '0;
    for (int b = 0; b < 8; b++) word[b*8+:8] = ref_cfg[(i/8)*8+b];
    word[(i%8)*8+:8] = cfg;
    csr_access(1, i < 8 ? CsrPmpcfg0 : CsrPmpcfg2, word);
    csr_access(0, CsrPmpaddrBase + 12'(i), '0);
  endtask

  task automatic pmp_clear();
    csr_access(1, CsrPmpcfg0, '0);
    csr_access(1, CsrPmpcfg2, '0);
  endtask

  // read every PMP register back
  task automatic pmp_read_all();
    csr_access(0, CsrPmpcfg0, '0);
    csr_access(0, CsrPmpcfg2, '0);
    for (int i = 0; i < PmpEntries; i++) csr_access(0, CsrPmpaddrBase + 12'(i), '0);
  endtask

  int unsigned cycle = 0;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  PtwReqHolds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ptw_req_valid_o && !ptw_req_ready_i) |=> (ptw_req_valid_o && $stable(
      ptw_req_o
  )))
  else $fatal(1, "walk request not held");

  // Page tables: a hash of the address, the ASID and generations that a fence bumps
  int unsigned gen_all = 0;
  int unsigned gen_asid[logic [16:0]];
  int unsigned gen_leaf[logic [39:0]];
  int unsigned gen_asid_leaf[logic [56:0]];

  function automatic logic [31:0] mix(logic [63:0] a, logic [31:0] salt);
    logic [63:0] x = a ^ {salt, ~salt};
    x = (x ^ (x >> 31)) * 64'h7FB5_D329_728E_A185;
    x = (x ^ (x >> 27)) * 64'h81DA_DEF4_BC2D_D44D;
    return x[63:32] ^ x[31:0];
  endfunction

  // Every choice reads only address bits above the level it decides, so leaves are consistent
  function automatic bit huge_region(vpn_t vpn, satp_mode_e mode);
    return mode == SatpSv48 && mix(vpn[35:27], 3) % 4 == 0;
  endfunction

  function automatic bit region_global(vpn_t vpn, satp_mode_e mode);
    return huge_region(vpn, mode) ? mix(vpn[35:27], 1) % 4 == 0 : mix(vpn[35:18], 1) % 4 == 0;
  endfunction

  function automatic logic [16:0] key_of(vpn_t vpn, logic [AsidWidth-1:0] asid, satp_mode_e mode);
    return region_global(vpn, mode) ? GlobalKey : {1'b0, asid};
  endfunction

  function automatic int leaf_level(vpn_t vpn, logic [AsidWidth-1:0] asid, satp_mode_e mode);
    logic [16:0] key = key_of(vpn, asid, mode);
    if (huge_region(vpn, mode)) return 3;
    if (mix({key, vpn[35:18]}, 4) % 4 == 0) return 2;
    if (mix({key, vpn[35:9]}, 5) % 3 == 0) return 1;
    return 0;
  endfunction

  function automatic logic [39:0] leaf_id(vpn_t vpn, int level);
    return {2'(level), 38'(vpn >> (9 * level))};
  endfunction

  function automatic int unsigned gen_of(vpn_t vpn, logic [AsidWidth-1:0] asid, int level,
                                         satp_mode_e mode);
    logic [16:0] key = key_of(vpn, asid, mode);
    logic [39:0] leaf = leaf_id(vpn, level);
    int unsigned g = gen_all;
    if (gen_asid.exists(key)) g += gen_asid[key];
    if (gen_leaf.exists(leaf)) g += gen_leaf[leaf];
    if (gen_asid_leaf.exists({key, leaf})) g += gen_asid_leaf[{key, leaf}];
    return g;
  endfunction

  // The walker's answer for a page
  function automatic ptw_resp_t walk(vpn_t vpn, logic [AsidWidth-1:0] asid, satp_mode_e mode);
    ptw_resp_t r;
    int level = leaf_level(vpn, asid, mode);
    logic [16:0] key = key_of(vpn, asid, mode);
    logic [63:0] id = {key, leaf_id(vpn, level)};
    int unsigned g = gen_of(vpn, asid, level, mode);
    logic [31:0] h = mix(id, g);
    r = '0;
    r.level = 2'(level);
    r.ppn = {mix(id, g + 7), mix(id, g + 9)};
    r.ppn &= ~((PpnWidth'(1) << (9 * level)) - 1);
    r.r = 1'b1;
    r.x = h[2:0] != 0;
    r.a = h[6:3] != 0;
    r.u = h[9:7] == 0;
    r.g = key == GlobalKey;
    r.d = 1'b1;
    r.fault = h[14:10] == 0 ? FaultPage : (h[14:10] == 1 ? FaultAccess : FaultNone);
    return r;
  endfunction

  // Expected translation of one page
  function automatic page_result_t expect_page(vpn_t vpn, bit noncanonical);
    page_result_t p;
    ptw_resp_t w;
    logic [VaddrWidth-1:0] va = {vpn, 12'h0};
    p = '0;
    if (priv_i == PrivM || satp_i.mode == SatpBare) begin
      if (va[47] || noncanonical) p.fault = FaultAccess;
      else p.ppn = vpn;
      return p;
    end
    if (noncanonical || (satp_i.mode == SatpSv39 && va[47:38] != '0 && va[47:38] != '1)) begin
      p.fault = FaultPage;
      return p;
    end
    w = walk(vpn, satp_i.asid, satp_i.mode);
    if (w.fault != FaultNone) p.fault = w.fault;
    else if (!w.x || !w.a) p.fault = FaultPage;
    else if ((w.u && priv_i == PrivS) || (!w.u && priv_i == PrivU)) p.fault = FaultPage;
    else begin
      if (w.level == 3) p.ppn = {w.ppn[PpnWidth-1:27], vpn[26:0]};
      else p.ppn = w.ppn | (vpn & ((PpnWidth'(1) << (9 * w.level)) - 1));
    end
    return p;
  endfunction

  function automatic trans_t expect_trans(itlb_req_t r);
    trans_t t;
    page_result_t p0, p1;
    vpn_t vpn0 = r.start[VaddrWidth-1:PageOffsetWidth];
    vpn_t vpn1 = vpn0 + 1'b1;
    p0 = expect_page(vpn0, r.noncanonical);
    t = '0;
    t.ppn0 = p0.ppn;
    t.fault0 = p0.fault;
    t.crosses = r.crosses;
    p1 = '0;
    if (r.crosses) begin
      if (p0.fault != FaultNone) begin
        t.fault1 = p0.fault;
      end else begin
        p1 = expect_page(vpn1, r.noncanonical || vpn0 == 36'h7_FFFF_FFFF);
        t.ppn1 = p1.ppn;
        t.fault1 = p1.fault;
      end
    end
    // PMP of the start line, and of the next one when the longest block from
    // this start reaches it, unless a page fault comes first
    if (p0.fault == FaultNone) begin
      t.pmp_deny0 = ref_line_denied({p0.ppn, r.start[11:6]}, priv_i);
      if (32'(r.start[5:0]) + BlockBytes + ParcelBytes <= LineBytes) t.pmp_deny1 = 1'b0;
      else if (r.start[11:6] != 6'h3F)
        t.pmp_deny1 = ref_line_denied({p0.ppn, r.start[11:6] + 6'd1}, priv_i);
      else if (r.crosses && p1.fault == FaultNone)
        t.pmp_deny1 = ref_line_denied({p1.ppn, 6'd0}, priv_i);
    end
    return t;
  endfunction

  // Walker model: answers from the tables as they were at the request handshake
  int unsigned walk_lat_max = 6, walk_ready_pct = 70;
  bit walk_busy;
  ptw_resp_t walk_answer;
  int unsigned walk_due;
  int unsigned walks = 0;
  vpn_t last_walk_vpn;
  int unsigned walk_req_cycles = 0;

  always @(posedge clk_i) if (rst_ni && ptw_req_valid_o) walk_req_cycles <= walk_req_cycles + 1;

  task automatic walker_drive();
    ptw_req_ready_i = !walk_busy && ($urandom() % 100) < walk_ready_pct;
    ptw_resp_valid_i = walk_busy && cycle >= walk_due;
    ptw_resp_i = ptw_resp_valid_i ? walk_answer : '0;
    // an answer in the handshake cycle itself
    if (!walk_busy && ptw_req_valid_o && ptw_req_ready_i && ($urandom() % 4) == 0) begin
      ptw_resp_valid_i = 1'b1;
      ptw_resp_i = walk(ptw_req_o.vpn, ptw_req_o.asid, ptw_req_o.mode);
    end
  endtask

  task automatic walker_sample();
    if (ptw_req_valid_o && ptw_req_ready_i) begin
      if (ptw_req_o.mode != satp_i.mode || ptw_req_o.asid != satp_i.asid)
        $fatal(
            1,
            "walk with mode %0d asid %h, satp has %0d %h (cycle %0d)",
            ptw_req_o.mode,
            ptw_req_o.asid,
            satp_i.mode,
            satp_i.asid,
            cycle
        );
      walks++;
      last_walk_vpn = ptw_req_o.vpn;
      if (!ptw_resp_valid_i) begin
        walk_busy = 1;
        walk_answer = walk(ptw_req_o.vpn, ptw_req_o.asid, ptw_req_o.mode);
        walk_due = cycle + $urandom() % (walk_lat_max + 1);
      end
    end else if (ptw_resp_valid_i) begin
      walk_busy = 0;
    end
  endtask

  // Requester
  bit open;
  itlb_req_t cur;
  trans_t allowed[$];
  int unsigned cur_at;
  bit cur_must_hit;
  itlb_req_t last_done;
  bit last_done_valid;
  int unsigned answers = 0, hits_checked = 0, faults_seen = 0, sfences = 0, sfence_in_walk = 0;

  task automatic do_sfence(sfence_t f);
    vpn_t vpn = f.vaddr[VaddrWidth-1:PageOffsetWidth];
    logic [16:0] key = {1'b0, f.asid};
    sfence_valid_i = 1'b1;
    sfence_i = f;
    // the tables change under the fence, so a translation it failed to remove is caught
    if (!f.vaddr_valid && !f.asid_valid) gen_all++;
    else if (!f.vaddr_valid) gen_asid[key] = (gen_asid.exists(key) ? gen_asid[key] : 0) + 1;
    else begin
      for (int l = 0; l < 4; l++) begin
        logic [39:0] leaf = leaf_id(vpn, l);
        if (!f.asid_valid) gen_leaf[leaf] = (gen_leaf.exists(leaf) ? gen_leaf[leaf] : 0) + 1;
        else
          gen_asid_leaf[{
            key, leaf
          }] = (gen_asid_leaf.exists(
              {key, leaf}
          ) ? gen_asid_leaf[{key, leaf}] : 0) + 1;
      end
    end
    sfences++;
    sfence_in_walk += walk_busy;
    last_done_valid = 0;
  endtask

  // One cycle; a new request goes out when one is given and none is open
  task automatic tick(bit want, itlb_req_t r, bit fence = 0, sfence_t f = '0, bit flush = 0);
    req_valid_i = 1'b0;
    req_i = '0;
    sfence_valid_i = 1'b0;
    sfence_i = '0;
    flush_i = 1'b0;
    walker_drive();
    #1;
    if (ev_pmp_deny_o && !(resp_valid_o && resp_o.pmp_deny0))
      $fatal(1, "PMP deny event without a denied start line (cycle %0d)", cycle);
    if (open && resp_valid_o) begin
      bit ok = 0;
      foreach (allowed[i]) if (resp_o === allowed[i]) ok = 1;
      if (!ok)
        $fatal(
            1,
            "start %h crosses %b noncanonical %b: got %h/%0d %h/%0d, want %h/%0d %h/%0d (cycle %0d)",
            cur.start,
            cur.crosses,
            cur.noncanonical,
            resp_o.ppn0,
            resp_o.fault0,
            resp_o.ppn1,
            resp_o.fault1,
            allowed[$].ppn0,
            allowed[$].fault0,
            allowed[$].ppn1,
            allowed[$].fault1,
            cycle
        );
      if (cur_must_hit && cycle != cur_at + 1)
        $fatal(1, "repeated request %h missed (cycle %0d)", cur.start, cycle);
      faults_seen += resp_o.fault0 != FaultNone || (cur.crosses && resp_o.fault1 != FaultNone);
      pmp_denied += resp_o.pmp_deny0 || resp_o.pmp_deny1;
      pmp_checked++;
      answers++;
      open = 0;
      last_done = cur;
      // only a clean answer leaves entries behind that a repeat must hit
      last_done_valid = resp_o.fault0 == FaultNone && (!cur.crosses || resp_o.fault1 == FaultNone);
    end else if (open && cycle > cur_at + RequestTimeout) begin
      $fatal(1, "request %h open for %0d cycles", cur.start, RequestTimeout);
    end
    if (flush && open) begin
      flush_i = 1'b1;
      open = 0;
    end
    if (want && !open) begin
      req_valid_i = 1'b1;
      req_i = r;
      cur = r;
      cur_at = cycle;
      cur_must_hit = last_done_valid && r == last_done;
      hits_checked += cur_must_hit;
      open = 1;
    end
    if (fence) do_sfence(f);
    if (open) begin
      if (fence || req_valid_i) begin
        if (req_valid_i) allowed.delete();
        allowed.push_back(expect_trans(cur));
      end
    end
    @(posedge clk_i);
    walker_sample();
    @(negedge clk_i);
  endtask

  task automatic idle();
    req_valid_i = 1'b0;
    req_i = '0;
    flush_i = 1'b0;
    sfence_valid_i = 1'b0;
    sfence_i = '0;
    ptw_req_ready_i = 1'b0;
    ptw_resp_valid_i = 1'b0;
    ptw_resp_i = '0;
  endtask

  task automatic do_reset(int unsigned cycles = 3);
    idle();
    @(negedge clk_i);
    #1 rst_ni = 1'b0;
    ref_pmp_reset();
    walk_busy = 0;
    open = 0;
    last_done_valid = 0;
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  task automatic request(itlb_req_t r);
    tick(1, r);
    while (open) tick(0, '0);
  endtask

  task automatic fence(sfence_t f);
    tick(0, '0, 1, f);
  endtask

  function automatic itlb_req_t make_req(logic [VaddrWidth-1:0] start, bit crosses = 0);
    itlb_req_t r;
    r.start = start;
    r.crosses = crosses;
    r.noncanonical = 1'b0;
    return r;
  endfunction

  // Addresses from a few regions so pages repeat; Sv39 addresses are mostly sign-extended
  logic [VaddrWidth-1:0] region_base[8];
  function automatic logic [VaddrWidth-1:0] rand_va();
    logic [VaddrWidth-1:0] va = region_base[$urandom()%8];
    va[38:12] ^= 27'($urandom() % 64) << ($urandom() % 20);
    va[11:0] = 12'($urandom()) & 12'hFFE;
    if (satp_i.mode == SatpSv39 && ($urandom() % 10) != 0) va[47:39] = {9{va[38]}};
    return va;
  endfunction

  function automatic itlb_req_t rand_req();
    itlb_req_t r = make_req(rand_va(), ($urandom() % 3) == 0);
    if (r.crosses) r.start[11:0] = 12'hFE0 | 12'($urandom() % 16 * 2);
    r.noncanonical = ($urandom() % 40) == 0;
    return r;
  endfunction

  // A leaf of the given level under the current ASID, searching the tables
  function automatic logic [VaddrWidth-1:0] find_level(int level);
    logic [VaddrWidth-1:0] va;
    vpn_t vpn;
    ptw_resp_t w;
    bit found = 0;
    int tries = 0;
    while (!found) begin
      va = {$urandom(), $urandom()};
      va[11:0] = '0;
      if (satp_i.mode == SatpSv39) va[47:39] = {9{va[38]}};
      vpn = va[VaddrWidth-1:PageOffsetWidth];
      w = walk(vpn, satp_i.asid, satp_i.mode);
      found = leaf_level(vpn, satp_i.asid, satp_i.mode) == level && w.fault == FaultNone && w.x &&
          w.a && !w.u;
      tries++;
      if (tries > 100000) $fatal(1, "no leaf of level %0d in mode %0d", level, satp_i.mode);
    end
    return va;
  endfunction

  task automatic set_mode(satp_mode_e mode, logic [AsidWidth-1:0] asid, priv_e priv);
    satp_i.mode = mode;
    satp_i.asid = asid;
    satp_i.ppn = 44'h123;
    priv_i = priv;
    last_done_valid = 0;
  endtask

  // Sv48 512 GiB leaf: two 1 GiB pieces, removed together by a fence naming a third address
  task automatic case_huge_leaf();
    logic [VaddrWidth-1:0] va;
    sfence_t f;
    set_mode(SatpSv48, 16'h7, PrivS);
    fence('0);
    va = find_level(3);
    va[38:30] = 9'h001;
    request(make_req(va));
    request(make_req(va));
    va[38:30] = 9'h002;
    request(make_req(va));
    request(make_req(va));
    f = '0;
    f.vaddr_valid = 1'b1;
    f.vaddr = va;
    f.vaddr[38:30] = 9'h1F0;
    fence(f);
    // both pieces must now translate with the new tables
    request(make_req(va));
    va[38:30] = 9'h001;
    request(make_req(va));
  endtask

  // Each kind of fence, with repeated requests that must still hit where they were not fenced
  task automatic case_fences();
    logic [VaddrWidth-1:0] a4k, a2m, a1g;
    sfence_t f;
    set_mode(SatpSv39, 16'h3, PrivS);
    fence('0);
    a4k = find_level(0);
    a2m = find_level(1);
    a1g = find_level(2);
    for (int kind = 0; kind < 4; kind++) begin
      request(make_req(a4k));
      request(make_req(a2m));
      request(make_req(a1g));
      request(make_req(a1g + 48'h12_3000));
      f = '0;
      f.vaddr_valid = kind[0];
      f.vaddr = a2m + 48'h1000;
      f.asid_valid = kind[1];
      f.asid = kind == 3 ? 16'h3 : 16'h9;
      fence(f);
      request(make_req(a4k));
      request(make_req(a2m));
      request(make_req(a1g));
      // another ASID sees its own tables and then returns
      satp_i.asid = 16'h9;
      last_done_valid = 0;
      request(make_req(a4k));
      satp_i.asid = 16'h3;
      last_done_valid = 0;
      request(make_req(a4k));
      request(make_req(a4k));
    end
  endtask

  // Installed entries for the survival checks: lookup address, ASID and the leaf it walked to
  typedef struct {
    logic [VaddrWidth-1:0] va;
    logic [AsidWidth-1:0]  asid;
    int                    level;
    bit                    is_global;
  } installed_t;

  installed_t installed[$];

  // A clean S-mode leaf of the given level, global or under the given ASID
  function automatic logic [VaddrWidth-1:0] find_page(int level, bit is_global,
                                                      logic [AsidWidth-1:0] asid);
    logic [VaddrWidth-1:0] va;
    vpn_t vpn;
    ptw_resp_t w;
    for (int tries = 0; tries < 200000; tries++) begin
      va = {$urandom(), $urandom()};
      va[11:0] = '0;
      if (satp_i.mode == SatpSv39) va[47:39] = {9{va[38]}};
      vpn = va[VaddrWidth-1:PageOffsetWidth];
      w   = walk(vpn, asid, satp_i.mode);
      if (region_global(
              vpn, satp_i.mode
          ) == is_global && leaf_level(
              vpn, asid, satp_i.mode
          ) == level && w.fault == FaultNone && w.x && w.a && !w.u)
        return va;
    end
    $fatal(1, "no clean leaf of level %0d global %0d", level, is_global);
    return '0;
  endfunction

  function automatic bit same_entry(installed_t a, installed_t b);
    return a.level == b.level && a.is_global == b.is_global && (a.is_global || a.asid == b.asid) &&
        (a.va[VaddrWidth-1:PageOffsetWidth] >> (9 * a.level)) ==
        (b.va[VaddrWidth-1:PageOffsetWidth] >> (9 * b.level));
  endfunction

  // The privileged architecture's rule for one entry
  function automatic bit fenced(installed_t e, sfence_t f);
    bit in_page = (e.va[VaddrWidth-1:PageOffsetWidth] >> (9 * e.level)) ==
        (f.vaddr[VaddrWidth-1:PageOffsetWidth] >> (9 * e.level));
    if (f.asid_valid && (e.is_global || e.asid != f.asid)) return 0;
    if (f.vaddr_valid && !in_page) return 0;
    return 1;
  endfunction

  task automatic install(logic [VaddrWidth-1:0] va, logic [AsidWidth-1:0] asid);
    installed_t e;
    vpn_t vpn = va[VaddrWidth-1:PageOffsetWidth];
    satp_i.asid = asid;
    last_done_valid = 0;
    request(make_req(va));
    e.va = va;
    e.asid = asid;
    e.level = leaf_level(vpn, asid, satp_i.mode);
    e.is_global = key_of(vpn, asid, satp_i.mode) == GlobalKey;
    // a walker fault leaves no entry behind
    if (walk(vpn, asid, satp_i.mode).fault != FaultNone) return;
    foreach (installed[i]) if (same_entry(installed[i], e)) return;
    installed.push_back(e);
  endtask

  // A survivor answers in the next cycle with no walk request; a removed page walks again
  task automatic lookup_after_fence(installed_t e, bit removed, logic [AsidWidth-1:0] asid);
    int unsigned req_cycles_before = walk_req_cycles;
    int unsigned walks_before = walks;
    satp_i.asid = asid;
    last_done_valid = 0;
    tick(1, make_req(e.va));
    if (!removed) begin
      cur_must_hit = 1;
      hits_checked++;
    end
    while (open) tick(0, '0);
    tick(0, '0);
    tick(0, '0);
    if (!removed && walk_req_cycles != req_cycles_before)
      $fatal(
          1,
          "page %h level %0d asid %h global %0d survives the fence but walked (cycle %0d)",
          e.va,
          e.level,
          e.asid,
          e.is_global,
          cycle
      );
    if (removed && (walks == walks_before || last_walk_vpn != e.va[VaddrWidth-1:PageOffsetWidth]))
      $fatal(
          1,
          "page %h level %0d asid %h global %0d was fenced but did not walk (cycle %0d)",
          e.va,
          e.level,
          e.asid,
          e.is_global,
          cycle
      );
  endtask

  // Fill the TLB with entries of two ASIDs and global ones, fence, then look up every entry
  task automatic case_fence_survivors();
    localparam logic [AsidWidth-1:0] AsidA = 16'h3, AsidB = 16'h9, AsidIdle = 16'h5;
    logic [VaddrWidth-1:0] pages[$];
    logic [AsidWidth-1:0] page_asid[$];
    sfence_t fences[$];
    sfence_t f;
    int unsigned survivors = 0, removed_count = 0;
    set_mode(SatpSv39, AsidA, PrivS);

    // pages of A, of B and global ones, at every level
    for (int level = 0; level < 3; level++) begin
      pages.push_back(find_page(level, 0, AsidA));
      page_asid.push_back(AsidA);
      pages.push_back(find_page(level, 0, AsidB));
      page_asid.push_back(AsidB);
      pages.push_back(find_page(level, 1, AsidA));
      page_asid.push_back(AsidA);
    end

    // fences: all, by ASID, idle ASID, then by address and by both aimed at each page
    fences.push_back('0);
    f = '0;
    f.asid_valid = 1'b1;
    f.asid = AsidA;
    fences.push_back(f);
    f.asid = AsidIdle;
    fences.push_back(f);
    foreach (pages[i]) begin
      installed_t target;
      target.va = pages[i];
      target.level = leaf_level(pages[i][VaddrWidth-1:PageOffsetWidth], page_asid[i], SatpSv39);
      f = '0;
      f.vaddr_valid = 1'b1;
      // a random 4 KiB page inside the target leaf
      f.vaddr = pages[i] | (48'({$urandom(), $urandom()}) & ((48'h1 << (12 + 9 * target.level)) - 1));
      fences.push_back(f);
      f.asid_valid = 1'b1;
      f.asid = page_asid[i];
      fences.push_back(f);
      f.asid = page_asid[i] == AsidA ? AsidB : AsidA;
      fences.push_back(f);
    end

    foreach (fences[n]) begin
      fence('0);
      installed.delete();
      // each page under its own ASID and under the other one
      foreach (pages[i]) begin
        install(pages[i], page_asid[i]);
        install(pages[i], page_asid[i] == AsidA ? AsidB : AsidA);
      end
      fence(fences[n]);

      // survivors first, so a reinstalled page cannot stand in for one
      foreach (installed[i])
      if (!fenced(installed[i], fences[n])) begin
        lookup_after_fence(installed[i], 0, installed[i].is_global ? AsidB : installed[i].asid);
        survivors++;
      end
      foreach (installed[i])
      if (fenced(installed[i], fences[n])) begin
        lookup_after_fence(installed[i], 1, installed[i].is_global ? AsidA : installed[i].asid);
        removed_count++;
      end
    end
    $display("fence survival: %0d fences, %0d lookups survived, %0d walked again", fences.size(),
             survivors, removed_count);
  endtask

  // A fence lands while a walk waits for its handshake or its answer
  task automatic case_fence_in_walk();
    sfence_t f;
    set_mode(SatpSv39, 16'h4, PrivS);
    for (int i = 0; i < 40; i++) begin
      itlb_req_t   r = rand_req();
      int unsigned wait_cycles = $urandom() % 6;
      walk_lat_max = 10;
      tick(1, r);
      repeat (wait_cycles) if (open) tick(0, '0);
      f = '0;
      f.vaddr_valid = $urandom() % 2;
      f.vaddr = r.start;
      fence(f);
      while (open) tick(0, '0);
    end
  endtask

  // Bare and M mode, canonical and bit-47 access faults
  task automatic case_bare_and_m();
    set_mode(SatpBare, 16'h0, PrivS);
    request(make_req(48'h0000_8000_1000));
    request(make_req(48'h8000_0000_1000));
    request(make_req(48'h0000_8000_1FF0, 1));
    request(make_req(48'h7FFF_FFFF_FFE0, 1));
    begin
      itlb_req_t r = make_req(48'h0000_4000_0000);
      r.noncanonical = 1'b1;
      request(r);
    end
    set_mode(SatpSv48, 16'h1, PrivM);
    request(make_req(48'h0000_8000_1000));
    request(make_req(48'hFFFF_8000_1000));
  endtask

  function automatic logic [PmpAddrWidth-1:0] napot(logic [PaddrWidth-1:0] base, int log2_size);
    return PmpAddrWidth'(base >> 2) | ((PmpAddrWidth'(1) << (log2_size - 3)) - 1);
  endfunction

  // Lines around the region at every privilege, each start line with its neighbour
  task automatic pmp_probe_lines(logic [PaddrWidth-1:0] base, int lines);
    priv_e privs[3] = '{PrivS, PrivU, PrivM};
    foreach (privs[p]) begin
      set_mode(SatpBare, 16'h0, privs[p]);
      for (int l = -2; l < lines + 2; l++) begin
        request(make_req(base + 48'(l * 64)));
        request(make_req(base + 48'(l * 64 + 30)));
        request(make_req(base + 48'(l * 64 + 32)));
        request(make_req(base + 48'(l * 64 + 62)));
      end
    end
  endtask

  // Each address mode, priority by entry number and the M, S and U rules, in
  // Bare mode so that lines are named by their physical address
  task automatic case_pmp_modes();
    localparam logic [PaddrWidth-1:0] Base = 48'h0000_8000_0000;
    localparam logic [7:0] CfgX = 8'h04, CfgTor = 8'h08, CfgNa4 = 8'h10, CfgNapot = 8'h18;
    localparam logic [3:0] NapotLow[8] = '{
        4'b0000, 4'b1000, 4'b0001, 4'b1001, 4'b0011, 4'b1011, 4'b0111, 4'b1111
    };
    pmp_clear();
    pmp_probe_lines(Base, 2);
    // TOR from the address of entry 0, with a top that is not line aligned
    pmp_set(0, 8'h00, PmpAddrWidth'(Base >> 2));
    pmp_set(1, CfgTor | CfgX, PmpAddrWidth'((Base + 48'h1010) >> 2));
    pmp_probe_lines(Base + 48'h0FC0, 3);
    pmp_probe_lines(Base - 48'h40, 2);
    // TOR in entry 0 starts at zero
    pmp_clear();
    pmp_set(0, CfgTor | CfgX, PmpAddrWidth'(Base >> 2));
    pmp_probe_lines(Base - 48'h80, 3);
    request(make_req(48'h0));
    // an NA4 write leaves entry 2 OFF, and a NAPOT region of eight bytes
    // reads back as its whole line
    pmp_clear();
    pmp_set(2, CfgNa4 | CfgX, PmpAddrWidth'((Base + 48'h2024) >> 2));
    pmp_set(3, CfgNapot | CfgX, napot(Base + 48'h3008, 3));
    pmp_probe_lines(Base + 48'h2000, 1);
    pmp_probe_lines(Base + 48'h3000, 1);
    pmp_read_all();
    // 1011 in the low bits reads back as 1111, a region of 128 bytes, and a
    // TOR entry above it starts at its line
    pmp_clear();
    pmp_set(7, CfgNapot | CfgX, PmpAddrWidth'((Base + 48'h6000) >> 2) | PmpAddrWidth'(4'b1011));
    pmp_set(8, CfgTor, PmpAddrWidth'((Base + 48'h6200) >> 2));
    pmp_probe_lines(Base + 48'h6000, 8);
    // the same stored address through every mode, and back
    pmp_set_mode(7, CfgTor | CfgX);
    pmp_probe_lines(Base + 48'h5FC0, 3);
    pmp_set_mode(7, CfgNa4 | CfgX);
    pmp_set_mode(7, 8'h00);
    pmp_set_mode(7, CfgNapot);
    pmp_probe_lines(Base + 48'h6000, 3);
    // zero to four trailing ones, bit 3 clear and set
    pmp_clear();
    foreach (NapotLow[k])
      pmp_set(k, CfgNapot | CfgX, PmpAddrWidth'((Base + 48'h10000 + 48'(k) * 48'h1000) >> 2) |
              PmpAddrWidth'(NapotLow[k]));
    pmp_read_all();
    foreach (NapotLow[k]) pmp_probe_lines(Base + 48'h10000 + 48'(k) * 48'h1000, 2);
    // a 4 KiB region without X inside an 8 KiB one with X: the lower entry wins
    pmp_clear();
    pmp_set(4, CfgNapot, napot(Base + 48'h4000, 12));
    pmp_set(5, CfgNapot | CfgX, napot(Base + 48'h4000, 13));
    pmp_probe_lines(Base + 48'h4FC0, 2);
    // the same two in the other order
    pmp_clear();
    pmp_set(4, CfgNapot | CfgX, napot(Base + 48'h4000, 13));
    pmp_set(5, CfgNapot, napot(Base + 48'h4000, 12));
    pmp_probe_lines(Base + 48'h4FC0, 2);
    // a block crossing into the next page checks that page's first line
    pmp_clear();
    pmp_set(6, CfgNapot | CfgX, napot(Base + 48'h5000, 12));
    set_mode(SatpBare, 16'h0, PrivS);
    request(make_req(Base + 48'h5FF0, 1));
    request(make_req(Base + 48'h4FF0, 1));
    pmp_read_all();
    pmp_clear();
  endtask

  // Locked entries ignore writes and hold M mode, a locked TOR entry locks the
  // address below it, and only reset clears them
  task automatic case_pmp_lock();
    localparam logic [PaddrWidth-1:0] Base = 48'h0000_9000_0000;
    pmp_clear();
    pmp_set(8, 8'h98, napot(Base, 12));
    pmp_set(9, 8'h8D, PmpAddrWidth'((Base + 48'h2000) >> 2));
    pmp_set(10, 8'h1C, napot(Base + 48'h3000, 12));
    // an NA4 write with L set leaves a locked OFF entry
    pmp_set(11, 8'h94, PmpAddrWidth'((Base + 48'h4010) >> 2));
    pmp_probe_lines(Base + 48'h0FC0, 2);
    pmp_probe_lines(Base + 48'h1FC0, 2);
    pmp_probe_lines(Base + 48'h2FC0, 2);
    pmp_probe_lines(Base + 48'h4000, 1);
    // rewrites of entries 8, 9 and 11 and of address 8 below the locked TOR
    // are ignored
    csr_access(1, CsrPmpcfg2, 64'h0000_0000_1F1F_1F1F);
    csr_access(1, CsrPmpaddrBase + 12'd8, 64'h0);
    csr_access(1, CsrPmpaddrBase + 12'd9, 64'h0);
    csr_access(1, CsrPmpaddrBase + 12'd10, Xlen'(napot(Base + 48'h8000, 12)));
    csr_access(1, CsrPmpaddrBase + 12'd11, Xlen'(napot(Base + 48'h4000, 12)));
    pmp_read_all();
    pmp_probe_lines(Base + 48'h0FC0, 2);
    pmp_probe_lines(Base + 48'h4000, 1);
    pmp_probe_lines(Base + 48'h7FC0, 2);
    do_reset();
    pmp_read_all();
    pmp_probe_lines(Base, 1);
  endtask

  // A random configuration: regions around the bench's address regions, an
  // allow-all entry at the end half of the time, and a lock now and then
  task automatic pmp_randomize();
    for (int i = 0; i < PmpEntries; i++) begin
      logic [7:0] cfg = 8'($urandom()) & 8'h1F;
      logic [PaddrWidth-1:0] a = rand_va();
      if (($urandom() % 16) == 0) cfg[7] = 1'b1;
      if (($urandom() % 3) == 0) cfg[4:3] = 2'd0;
      // NAPOT from a region size, or from any address with its low bits as they come
      if (cfg[4:3] == 2'd3 && ($urandom() % 3) != 0) pmp_set(i, cfg, napot(a, 6 + $urandom() % 20));
      else pmp_set(i, cfg, PmpAddrWidth'(a >> 2));
    end
    if ($urandom() % 2) pmp_set(15, 8'h1C, {PmpAddrWidth{1'b1}});
  endtask

  // Random traffic over modes, privileges and ASIDs
  task automatic random_phase(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      if (i % 400 == 0) begin
        satp_mode_e m = ($urandom() % 8) == 0 ? SatpBare : (($urandom() % 2) ? SatpSv39 : SatpSv48);
        // a mode change comes with a full fence, as software does
        set_mode(m, 16'($urandom() % 3),
                 ($urandom() % 6) == 0 ? PrivU : (($urandom() % 8) == 0 ? PrivM : PrivS));
        fence('0);
        pmp_randomize();
        walk_lat_max   = $urandom() % 30;
        walk_ready_pct = 20 + $urandom() % 81;
      end
      if (($urandom() % 20) == 0) begin
        satp_i.asid = 16'($urandom() % 3);
        last_done_valid = 0;
      end
      if (($urandom() % 30) == 0) begin
        sfence_t f = '0;
        f.vaddr_valid = $urandom() % 2;
        f.vaddr = rand_va();
        f.asid_valid = $urandom() % 2;
        f.asid = 16'($urandom() % 3);
        fence(f);
      end
      // repeat the last request now and then to check it hits
      if (($urandom() % 5) == 0 && last_done_valid) request(last_done);
      else request(rand_req());
      // a flush with a request open drops it
      if (($urandom() % 50) == 0) begin
        tick(1, rand_req());
        tick(0, '0, 0, '0, 1);
      end
    end
  endtask

  initial begin
    int unsigned seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    for (int i = 0; i < 8; i++) region_base[i] = {$urandom(), $urandom()};
    idle();
    set_mode(SatpSv39, 16'h1, PrivS);
    do_reset();
    // a request in the first cycle after reset
    request(make_req(find_level(0)));
    case_bare_and_m();
    $display("%0t case_pmp_modes", $time);
    case_pmp_modes();
    $display("%0t case_pmp_lock", $time);
    case_pmp_lock();
    case_fences();
    case_fence_survivors();
    case_huge_leaf();
    case_fence_in_walk();
    random_phase(RandomRequests / 2);
    // reset with a walk in flight, then a request at once
    set_mode(SatpSv39, 16'h2, PrivS);
    tick(1, rand_req());
    tick(0, '0);
    do_reset(2);
    request(rand_req());
    random_phase(RandomRequests / 2);
    $display("answers %0d, hits checked %0d, faults %0d, walks %0d, fences %0d (%0d during a walk)",
             answers, hits_checked, faults_seen, walks, sfences, sfence_in_walk);
    $display("PMP: %0d answers with a denied line out of %0d", pmp_denied, pmp_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
