// Page walker: one leaf size over the image, pages that fault until the back
// end has seen their fault, random latency
class cu_ptw_model;

  virtual cu_tb_if vif;
  cu_tb_cfg cfg;
  cu_rng rng;
  cu_mem_image image;

  satp_mode_e mode;
  logic [AsidWidth-1:0] asid;
  bit user;
  int level;
  longint unsigned phys_offset;
  longint unsigned map_low;
  longint unsigned map_high;

  // 4 KiB virtual page numbers that fault until mapped, with the fault kind
  fault_e lazy[longint unsigned];
  fault_e mapped[longint unsigned];

  // one virtual page mapped elsewhere under one ASID, never global
  bit alias_valid;
  longint unsigned alias_vpn;
  longint unsigned alias_source;
  logic [AsidWidth-1:0] alias_asid;

  bit busy;
  longint resp_at;
  ptw_resp_t resp;
  longint now;
  int errors;
  int walks;
  int faults_given;

  function new(virtual cu_tb_if vif, cu_tb_cfg cfg, cu_mem_image image);
    this.vif = vif;
    this.cfg = cfg;
    this.image = image;
    rng = new(cfg.seed * 5 + 7);
    mode = SatpBare;
    asid = '0;
    user = cfg.user_mode != 0;
    level = cfg.leaf_level;
    phys_offset = cfg.phys_offset;
    map_low = image.low_addr;
    map_high = image.high_addr;
    busy = 0;
    alias_valid = 0;
  endfunction

  function void reset();
    busy = 0;
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR %0t ptw: %s", $time, msg);
  endfunction

  function void make_lazy(longint unsigned vaddr, fault_e kind);
    lazy[vaddr>>12] = kind;
  endfunction

  function bit is_lazy(longint unsigned vaddr);
    return lazy.exists(vaddr >> 12);
  endfunction

  function void map_page(longint unsigned vaddr);
    if (lazy.exists(vaddr >> 12)) mapped[vaddr>>12] = lazy[vaddr>>12];
    lazy.delete(vaddr >> 12);
  endfunction

  // a walk answered before the page was mapped may still deliver its fault
  function bit was_lazy(longint unsigned vaddr);
    return mapped.exists(vaddr >> 12);
  endfunction

  function ptw_resp_t walk(logic [VpnWidth-1:0] vpn);
    ptw_resp_t r;
    longint unsigned vaddr, leaf_bytes, base;
    r = '0;
    vaddr = longint'(vpn) << 12;
    leaf_bytes = 64'd1 << (12 + 9 * level);
    base = vaddr & ~(leaf_bytes - 1);
    if (lazy.exists(vpn)) begin
      r.fault = lazy[vpn];
      faults_given++;
      return r;
    end
    // a superpage maps all of its range, as a real table would
    if (base < (map_low & ~(leaf_bytes - 1)) || base > (map_high & ~(leaf_bytes - 1))) begin
      r.fault = FaultPage;
      return r;
    end
    r.ppn = PpnWidth'((base + phys_offset) >> 12);
    r.level = level[1:0];
    r.r = 1'b1;
    r.x = 1'b1;
    r.a = 1'b1;
    r.d = 1'b1;
    r.u = user;
    r.g = rng.chance(50);
    r.fault = FaultNone;
    if (alias_valid && longint'(vpn) == alias_vpn) begin
      r.g = 1'b0;
      if (asid == alias_asid) r.ppn = PpnWidth'(alias_source + (phys_offset >> 12));
    end
    return r;
  endfunction

  function void drive();
    vif.ptw_req_ready = !busy && rng.chance(cfg.ptw_ready_pct);
    vif.ptw_resp_valid = busy && now >= resp_at;
    vif.ptw_resp = resp;
  endfunction

  function void sample ();
    if (vif.ptw_resp_valid) busy = 0;
    if (vif.ptw_req_valid && vif.ptw_req_ready) begin
      walks++;
      if (mode == SatpBare) fail("walk requested in Bare mode");
      if (vif.ptw_req.mode != mode)
        fail($sformatf("walk mode %0d, satp mode %0d", vif.ptw_req.mode, mode));
      if (vif.ptw_req.asid != asid)
        fail($sformatf("walk ASID %h, satp ASID %h", vif.ptw_req.asid, asid));
      busy = 1;
      resp_at = now + rng.range(1, cfg.ptw_lat_max);
      resp = walk(vif.ptw_req.vpn);
    end
  endfunction

endclass
