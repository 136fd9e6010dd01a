// Register port driver with a model of the shadows and counter bounds
class cu_csr_agent;

  typedef struct {
    csr_req_t req;
    logic [Xlen-1:0] rdata;
    bit error;
    bit check_data;
    longint unsigned low;
    longint unsigned high;
    int counter;
  } expect_t;

  virtual cu_tb_if vif;
  cu_tb_cfg cfg;
  cu_rng rng;
  cu_ptw_model ptw;
  bit uop_cache_built;
  bit prefetch_built;

  csr_req_t queue[$];
  bit busy;
  csr_req_t current;
  bit resp_due;
  expect_t pending;

  satp_t satp;
  logic [1:0] ctrl;

  // per-cycle totals kept by the back end, newest last
  longint unsigned uops_history[$];
  longint unsigned idle_history[$];
  longint unsigned redirect_history[$];
  int backend_redirects;

  int errors;
  int accesses;
  int counter_checks;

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
    busy = 0;
    resp_due = 0;
    satp = '0;
    ctrl = {prefetch_built, uop_cache_built};
    uops_history = '{0, 0, 0};
    idle_history = '{0, 0, 0};
    redirect_history = '{0, 0, 0};
    backend_redirects = 0;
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

  function void read(logic [CsrAddrWidth-1:0] addr);
    csr_req_t r;
    r.addr  = addr;
    r.write = 1'b0;
    r.wdata = '0;
    queue.push_back(r);
  endfunction

  function void write(logic [CsrAddrWidth-1:0] addr, logic [Xlen-1:0] data);
    csr_req_t r;
    r.addr  = addr;
    r.write = 1'b1;
    r.wdata = data;
    queue.push_back(r);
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
    end else begin
      logic [CsrAddrWidth-1:0] addr;
      addr = 12'(rng.range(0, 4095));
      if (addr == CsrSatp || addr == CsrCtrl || addr[11:3] == CsrEventBase[11:3]) addr = 12'h7C1;
      if (rng.chance(50)) read(addr);
      else write(addr, {rng.next()});
    end
  endfunction

  function expect_t respond(csr_req_t r);
    expect_t e;
    e.req = r;
    e.rdata = '0;
    e.error = 0;
    e.check_data = 1;
    e.counter = -1;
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
    end else if (r.addr[11:3] == CsrEventBase[11:3]) begin
      // writes to the counters are left unchecked: the specification does not say
      e.check_data = 0;
      if (!r.write) begin
        e.counter = int'(r.addr[2:0]);
        e.low = r.addr[2:0] == 3'(EvUops) ? uops_history[0] : idle_history[0];
        if (r.addr[2:0] == 3'(EvRedirects)) e.low = redirect_history[0];
      end
    end else begin
      e.error = 1;
      e.check_data = 0;
    end
    return e;
  endfunction

  function void drive();
    if (!busy && queue.size() > 0) begin
      busy = 1;
      current = queue.pop_front();
    end
    vif.csr_valid = busy;
    vif.csr = current;
  endfunction

  function void check(expect_t e, csr_resp_t resp);
    string what;
    what = $sformatf("%s %h", e.req.write ? "write" : "read", e.req.addr);
    if (resp.error != e.error)
      fail($sformatf("%s: error %0d, expected %0d", what, resp.error, e.error));
    if (e.check_data && resp.rdata != e.rdata)
      fail($sformatf("%s: rdata %h, expected %h", what, resp.rdata, e.rdata));
    if (e.counter == int'(EvUops) || e.counter == int'(EvDeliverIdle)) begin
      longint unsigned high;
      high = e.counter == int'(EvUops) ? uops_history[$] : idle_history[$];
      counter_checks++;
      if (resp.rdata < e.low || resp.rdata > high)
        fail($sformatf("%s: %0d outside [%0d, %0d]", what, resp.rdata, e.low, high));
    end else if (e.counter == int'(EvRedirects)) begin
      counter_checks++;
      if (resp.rdata < e.low)
        fail($sformatf("%s: %0d redirects, the back end alone made %0d", what, resp.rdata, e.low));
    end
  endfunction

  // totals must be pushed by the back end before this runs
  function void sample (longint unsigned uops_total, longint unsigned idle_total);
    uops_history.push_back(uops_total);
    idle_history.push_back(idle_total);
    redirect_history.push_back(longint'(backend_redirects));
    if (uops_history.size() > 4) begin
      void'(uops_history.pop_front());
      void'(idle_history.pop_front());
      void'(redirect_history.pop_front());
    end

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
      pending  = respond(current);
      resp_due = 1;
    end
  endfunction

endclass
