// Builds the agents, runs the cycle loop, resets, and reports
class cu_env;

  virtual cu_tb_if vif;
  cu_tb_cfg cfg;
  cu_rng rng;
  cu_mem_image image;
  cu_commit_log log;
  cu_ref_model model;
  cu_l2_model l2;
  cu_ptw_model ptw;
  cu_trace_checker trace;
  cu_csr_agent csr;
  cu_backend backend;
  cu_coverage cov;
  cu_offer_monitor fast;
  cu_addr_spaces spaces;
  cu_line_checker lines;
  cu_pmp_agent pmp;

  longint now;
  int errors;
  int resets_left;
  longint next_reset;
  int resets_done;
  int steady_phase;

  // cycles since reset was released: 1 in cycle 0, which ends at the first
  // rising edge with rst_ni high
  int after_release;
  // rst_ni low from time zero, without a falling edge
  bit from_time_zero;
  int reset_checks;
  int first_access_checks;

  function new(virtual cu_tb_if vif);
    this.vif = vif;
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR %0t env: %s", $time, msg);
  endfunction

  function void build(bit uop_cache_built, bit prefetch_built);
    string path;
    cfg = new();
    cfg.setup();
    rng   = new(cfg.seed * 17 + 1);
    image = new();
    log   = new();
    if (!$value$plusargs("image=%s", path) || !image.load(path))
      $fatal(1, "no program image (+image=)");
    if (!$value$plusargs("log=%s", path) || !log.load(path)) $fatal(1, "no commit log (+log=)");
    model = new(image);
    l2 = new(vif, cfg, image);
    ptw = new(vif, cfg, image);
    cov = new();
    lines = new(vif, cfg);
    trace = new(vif, cov);
    csr = new(vif, cfg, ptw, uop_cache_built, prefetch_built);
    backend = new(vif, cfg, model, log, l2, ptw, trace, csr, cov);
    spaces = new(cfg, log, image, ptw);
    if (spaces.active) backend.spaces = spaces;
    fast = new(vif, cfg, backend, log, uop_cache_built);
    fast.csr = csr;
    pmp = new(cfg, csr);
    backend.pmp = pmp;
    from_time_zero = $test$plusargs("reset_no_edge");

    l2.phys_offset = cfg.paging_mode != 0 ? cfg.phys_offset : 0;
    l2.identity_line = log.at(0) >> 6;
    l2.identity_valid = l2.phys_offset != 0;
    setup_faults();
    resets_left = cfg.resets_mid;
    next_reset  = rng.range(log.size() / 10, log.size() * 8 / 10);
    cfg.show();
    $display("program: %0d bytes at %h, %0d instructions in the log", image.bytes.num(),
             image.low_addr, log.size());
  endfunction

  function void setup_faults();
    longint unsigned addr;
    string name;
    for (int i = 0; i < 4; i++) begin
      name = i == 0 ? "lazy_page=%h" : $sformatf("lazy_page%0d=%%h", i);
      if ($value$plusargs(name, addr))
        ptw.make_lazy(addr, cfg.lazy_access != 0 ? FaultAccess : FaultPage);
      name = i == 0 ? "err_line=%h" : $sformatf("err_line%0d=%%h", i);
      if ($value$plusargs(name, addr)) l2.add_error_line(addr);
    end
    // never the first line: it runs in M mode before paging starts
    for (int i = 0; i < cfg.lazy_pages; i++) begin
      addr = image.low_addr + longint'(rng.range(0, int'(image.high_addr - image.low_addr)));
      if ((addr >> 12) != (log.at(0) >> 12))
        ptw.make_lazy(addr, rng.chance(20) ? FaultAccess : FaultPage);
    end
    for (int i = 0; i < cfg.l2_err_lines; i++) begin
      addr = image.low_addr + longint'(rng.range(0, int'(image.high_addr - image.low_addr)));
      l2.add_error_line(addr);
    end
  endfunction

  function void set_time(longint cycle);
    now = cycle;
    l2.now = cycle;
    lines.now = cycle;
    ptw.now = cycle;
    backend.now = cycle;
    fast.now = cycle;
  endfunction

  function void reset_agents();
    l2.reset();
    ptw.reset();
    trace.reset();
    csr.reset();
    backend.reset();
    fast.reset();
    lines.reset();
    if (pmp != null) pmp.reset();
  endfunction

  function void drive_idle();
    vif.deliver_ready = 0;
    vif.be_redirect_valid = 0;
    vif.be_redirect = '0;
    vif.commit_valid = 0;
    vif.commit = '0;
    vif.arready = 0;
    vif.rvalid = 0;
    vif.r = '0;
    vif.inval_valid = 0;
    vif.inval_addr = '0;
    vif.ptw_req_ready = 0;
    vif.ptw_resp_valid = 0;
    vif.ptw_resp = '0;
    vif.csr_valid = 0;
    vif.csr = '0;
  endfunction

  function void check_reset_outputs();
    if (vif.deliver_valid !== '0) fail("deliver_valid_o high in reset");
    if (vif.arvalid !== 1'b0) fail("m_axi_arvalid_o high in reset");
    if (vif.rready !== 1'b0) fail("m_axi_rready_o high in reset");
    if (vif.inval_ready !== 1'b0) fail("inval_ready_o high in reset");
    if (vif.ptw_req_valid !== 1'b0) fail("ptw_req_valid_o high in reset");
    if (vif.csr_ready !== 1'b0) fail("csr_ready_o high in reset");
    if (vif.csr_resp_valid !== 1'b0) fail("csr_resp_valid_o high in reset");
    if (vif.trace_valid !== 1'b0) fail("trace_valid_o high in reset");
    reset_checks++;
  endfunction

  // Reset held for a few cycles and released at a falling edge. The inputs
  // stay idle in reset, so the outputs can only change at the assertion and
  // at clock edges, and they are checked after each of them.
  task hold_reset(int cycles);
    vif.rst_n = 0;
    reset_agents();
    drive_idle();
    // held low from time zero, the outputs are first checked after a clock edge
    if (!from_time_zero) begin
      #1;
      check_reset_outputs();
    end
    from_time_zero = 0;
    for (int n = 0; n <= cycles; n++) begin
      @(posedge vif.clk);
      #1;
      check_reset_outputs();
      @(negedge vif.clk);
      if (n == cycles) break;
      #1;
      check_reset_outputs();
    end
    vif.rst_n = 1;
    after_release = 0;
  endtask

  // Ready outputs rise at the first rising edge after the release, so cycle 1
  // is the first that can carry a transfer. Valid outputs come from flops
  // that reset clears, so none is high in cycle 0 either.
  function void check_after_release();
    if (after_release == 1) begin
      if (vif.csr_ready !== 1'b0) fail("csr_ready_o high in cycle 0 after reset");
      if (vif.inval_ready !== 1'b0) fail("inval_ready_o high in cycle 0 after reset");
      if (vif.rready !== 1'b0) fail("m_axi_rready_o high in cycle 0 after reset");
      if (vif.deliver_valid !== '0 || vif.trace_valid !== 1'b0 || vif.ptw_req_valid !== 1'b0 ||
          vif.arvalid !== 1'b0 || vif.csr_resp_valid !== 1'b0)
        fail("a valid output high in cycle 0 after reset");
    end else if (after_release == 2) begin
      if (vif.csr_ready !== 1'b1) fail("csr_ready_o low in cycle 1 after reset");
      if (vif.inval_ready !== 1'b1) fail("inval_ready_o low in cycle 1 after reset");
      if (vif.rready !== 1'b1) fail("m_axi_rready_o low in cycle 1 after reset");
      if (vif.csr_resp_valid !== 1'b0) fail("csr_resp_valid_o high in cycle 1 after reset");
      if (cfg.reset_first_access != 0) begin
        if (!(vif.csr_valid && vif.csr_ready && vif.csr.addr == CsrCtrl))
          fail("the register read offered in cycle 1 after reset was not taken");
        if (!(vif.inval_valid && vif.inval_ready))
          fail("the invalidation offered in cycle 1 after reset was not taken");
        first_access_checks++;
      end
    end
  endfunction

  function void drive();
    if (after_release < 3) after_release++;
    // an access on every port in cycle 1, the first that may carry one
    if (cfg.reset_first_access != 0 && after_release == 2) begin
      csr.read(CsrCtrl);
      l2.inval_busy = 1;
      l2.inval_line = (image.low_addr + l2.phys_offset) >> 6;
      l2.inval_byte = 0;
    end
    // micro-op cache off, then read back
    if (cfg.uop_cache_off != 0 && after_release == 2) begin
      csr.write(CsrCtrl, Xlen'(csr.ctrl & 2'b10));
      csr.read(CsrCtrl);
    end
    if (backend.pos < log.size()) l2.demand_line = (log.at(backend.pos) + l2.phys_offset) >> 6;
    l2.drive();
    ptw.drive();
    if (cfg.csr_pct > 0 && rng.chance(cfg.csr_pct) && csr.queue.size() < 2)
      csr.random_access(cfg.paging_mode == 0);
    csr.drive();
    backend.drive();
    if (cfg.reset_first_access != 0 && after_release <= 2) vif.deliver_ready = 1;
  endfunction

  function void sample ();
    check_after_release();
    trace.sample();
    l2.sample();
    ptw.sample();
    backend.sample();
    fast.sample();
    cut.sample(vif, backend);
    race.sample(vif, backend);
    lines.sample();
    csr.l2_stale = l2.stale_marked;
    csr.sample(backend.uops_total, backend.idle_total);
  endfunction

  // block cuts against the model and races in the rows of a hot block, each
  // off unless its plusargs ask for it
  cu_cut_checker cut = new();
  cu_row_race race = new();

  function int total_errors();
    return errors + l2.errors + ptw.errors + trace.errors + csr.errors + backend.errors +
        fast.errors + lines.errors + pmp.errors + cut.errors + race.errors;
  endfunction

  task run();
    longint cycle;
    longint drain;
    bit released;
    cycle = 0;
    set_time(0);
    vif.reset_pc = VaddrWidth'(log.at(0));
    hold_reset(cfg.reset_cycles > 0 ? cfg.reset_cycles : rng.range(2, 10));
    drain = -1;
    // the falling edge that releases reset also drives the first cycle
    released = 1;
    while (1) begin
      if (!released) @(negedge vif.clk);
      released = 0;
      cycle++;
      set_time(cycle);
      // at a random point of the program, which then runs again from the start
      if (resets_left > 0 && backend.pos >= next_reset) begin
        // asserted between edges, as an asynchronous reset may be
        #2;
        resets_left--;
        steady_phase = 0;
        resets_done++;
        $display("reset at cycle %0d in mid-traffic", cycle);
        hold_reset(rng.range(1, 8));
        released = 1;
        drain = -1;
        next_reset = rng.range(log.size() / 10, log.size() * 8 / 10);
        continue;
      end
      drive();
      #1;
      sample ();
      if (total_errors() > 0) break;
      if (cycle >= cfg.max_cycles) begin
        fail($sformatf("time-out after %0d cycles at log position %0d", cycle, backend.pos));
        break;
      end
      if (backend.done && !backend.redirect_pending && csr.idle() && drain < 0) begin
        drain = cycle + 40;
        // counters checked once the run is over
        csr.read_counters();
      end
      if (cfg.steady_end > 0 && steady_phase < 2 &&
          backend.pos >= (steady_phase == 0 ? cfg.steady_start : cfg.steady_end)) begin
        steady_phase++;
        csr.read_counters(steady_phase);
      end
      if (drain >= 0 && cycle >= drain && csr.idle() && backend.blocks.size() == 0) break;
      if (drain >= 0 && cycle >= drain + 2000) begin
        fail("blocks left uncommitted at the end");
        break;
      end
    end
    report(cycle);
  endtask

  function void report(longint cycles);
    $display("run: %0d cycles, %0d instructions, %0d micro-ops taken, %0d discarded", cycles,
             backend.insns, backend.uops_total, backend.discarded);
    $display("run: %0d wrong-path micro-ops decoded and checked", backend.wrong_path_checked);
    $display(
        "run: %0d redirects (%0d mispredicts, %0d replays, %0d injected, %0d faults), %0d commits",
        backend.redirects, backend.mispredicts, backend.replays, backend.injected, backend.faults,
        backend.commits);
    $display("run: %0d L2 requests, %0d invalidations (%0d aimed at a pending fill), %0d walks",
             l2.requests_seen, l2.inval_count, l2.inval_racing, ptw.walks);
    $display(
        "run: %0d blocks traced, %0d restarts checked, %0d chain checks, %0d chain breaks, %0d return-stack overflows",
        trace.traced, trace.restarts_checked, trace.chain_checked, trace.chain_breaks,
        trace.ras_overflows);
    $display("run: %0d register accesses, %0d counter checks (%0d exact), %0d counter writes",
             csr.accesses, csr.counter_checks, csr.exact_checks, csr.counter_writes);
    $display("run: %0d return-stack tops checked, %0d unknown, %0d resets in mid-traffic",
             trace.tops_checked, trace.tops_unknown, resets_done);
    $display("run: %0d block shapes checked", trace.shapes_checked);
    $display("reset: %0d output checks in reset, %0d first accesses, %0d first R beats",
             reset_checks, first_access_checks, l2.first_beats_checked);
    if (reset_checks == 0) fail("no output checked in reset");
    if (cfg.reset_first_access != 0 && first_access_checks < resets_done + 1)
      fail($sformatf("first accesses after %0d of %0d resets", first_access_checks,
                     resets_done + 1));
    if (cfg.reset_first_access != 0 && l2.first_beats_checked < resets_done + 1)
      fail($sformatf("first R beats after %0d of %0d resets", l2.first_beats_checked,
                     resets_done + 1));
    begin
      event_e shown[5];
      string  line;
      shown = '{EvIcacheMiss, EvIcacheStall, EvPrefetchReq, EvPrefetchDrop, EvPmpDeny};
      line  = "counters at the end:";
      foreach (shown[i]) begin
        if (csr.last_read_valid[int'(shown[i])])
          line = {line, $sformatf(" %s %0d", shown[i].name(), csr.last_read[int'(shown[i])])};
      end
      $display("%s", line);
    end
    if (resets_done < cfg.resets_mid)
      fail($sformatf("%0d resets in mid-traffic, %0d asked for", resets_done, cfg.resets_mid));
    if (cfg.expect_second_fault != 0 && backend.second_faults_expected == 0)
      fail($sformatf("no fault micro-op at %h with fault_second set", cfg.expect_second_fault));
    if (cfg.replay_permille > 0 && backend.replays == 0)
      fail("no redirect at a control transfer that was predicted right");
    if (cfg.leaf_switch_at > 0 && !backend.leaf_switched)
      fail($sformatf(
           "the walker never changed its leaves (log position %0d not reached)", cfg.leaf_switch_at
           ));
    if (backend.faults < cfg.expect_faults)
      fail($sformatf(
           "%0d fault micro-ops on the correct path, expected at least %0d",
           backend.faults,
           cfg.expect_faults
           ));
    lines.report();
    pmp.report(csr.last_read[EvPmpDeny], csr.last_read_valid[EvPmpDeny], backend.done);
    cov.report();
    if (cfg.steady_end > 0) report_steady();
    if (cfg.perf_decode != 0) report_decode();
    if (cfg.perf_redirect != 0) report_redirect();
    fast.report();
    if (cfg.perf_prefetch != 0) report_prefetch();
    if (total_errors() == 0 && backend.done) begin
      $display("TEST PASSED");
    end else begin
      if (!backend.done) $display("ERROR: program not finished");
      $display("TEST FAILED (%0d errors)", total_errors());
    end
  endfunction

  // overrides, early redirects and redirects must not rise in a steady loop
  function void report_steady();
    event_e watched[3];
    watched = '{EvOverrides, EvEarlyRedir, EvRedirects};
    if (steady_phase < 2) begin
      fail("steady window: the program ended before the window closed");
      return;
    end
    foreach (watched[i]) begin
      int c;
      c = int'(watched[i]);
      if (!csr.window_seen[0][c] || !csr.window_seen[1][c]) begin
        fail($sformatf("steady window: %s not read at both ends", watched[i].name()));
        continue;
      end
      $display("steady window: %s %0d at the start, %0d at the end", watched[i].name(),
               csr.window_value[0][c], csr.window_value[1][c]);
      if (csr.window_value[1][c] != csr.window_value[0][c])
        fail($sformatf(
             "steady window: %s rose by %0d",
             watched[i].name(),
             csr.window_value[1][c] - csr.window_value[0][c]
             ));
    end
  endfunction

  function void report_decode();
    longint insns, cycles;
    real ipc;
    if (backend.warm_cycle < 0 || !backend.done || backend.done_cycle <= backend.warm_cycle) begin
      fail("decode path: no measurement window");
      return;
    end
    insns = longint'(log.size() - backend.warm_pos);
    cycles = backend.done_cycle - backend.warm_cycle;
    ipc = real'(insns) / real'(cycles);
    $display(
        "decode path: %0.2f instructions per cycle, %0d instructions in %0d cycles, %0d micro-ops delivered, %0d from the micro-op cache (target 4.5)",
        ipc, insns, cycles, backend.window_uops, backend.window_uops_from_uc);
    if (backend.window_uops_from_uc != 0)
      fail($sformatf(
           "decode path: %0d micro-ops of the window came from the micro-op cache",
           backend.window_uops_from_uc
           ));
    if (ipc < 4.5) fail("decode path below its target");
  endfunction

  // the two builds are compared by the runner, which reads this line
  function void report_prefetch();
    if (!csr.last_read_valid[EvIcacheStall] || !csr.last_read_valid[EvPrefetchReq] ||
        !csr.last_read_valid[EvPrefetchDrop]) begin
      fail("prefetch figure: counters not read at the end");
      return;
    end
    $display("icache stall: %0d cycles, %0d prefetch requests, %0d prefetch drops",
             csr.last_read[EvIcacheStall], csr.last_read[EvPrefetchReq],
             csr.last_read[EvPrefetchDrop]);
  endfunction

  function void report_redirect();
    int  count;
    int  worst;
    real mean;
    count = backend.slow_hit_latencies.size();
    worst = 0;
    mean  = 0;
    foreach (backend.slow_hit_latencies[i]) begin
      if (backend.slow_hit_latencies[i] > worst) worst = backend.slow_hit_latencies[i];
      mean += real'(backend.slow_hit_latencies[i]);
    end
    if (count > 0) mean /= real'(count);
    $display(
        "redirect latency, slow path: worst %0d mean %0.2f cycles over %0d redirects, %0d micro-op cache hits left out (limit 9)",
        worst, mean, count, backend.fast_hits);
    if (count < cfg.perf_redirect_min)
      fail($sformatf(
           "redirect latency: %0d slow-path redirects to a resident line, %0d needed",
           count,
           cfg.perf_redirect_min
           ));
    if (worst > 9) fail("redirect latency above its limit");
  endfunction

endclass
