// Test knobs: drawn once per test by randomize(), then plusargs override them
class cu_tb_cfg;

  int unsigned seed;

  // L2
  rand int l2_lat_min;
  rand int l2_lat_max;
  rand bit l2_fixed;
  rand bit l2_ooo;
  rand bit l2_interleave;
  rand int l2_ar_ready_pct;
  rand int l2_r_gap_pct;
  int l2_err_lines;
  rand int inval_pct;
  rand int inval_race_pct;
  // racing invalidations aimed at the youngest pending request, in percent
  int inval_race_young;
  // invalidate every pending request once per fill, or those this many lines
  // ahead of the next correct-path instruction
  int inval_every_fill;
  int inval_ahead;
  int check_behind_miss;

  // PMP entries set up at the first instruction, the privilege then (0 U,
  // 1 S, 3 M) and the fault that ends a test with a locked entry
  int pmp_setup;
  int pmp_priv;
  longint unsigned pmp_stop_at;

  // page walker
  int paging_mode;
  int leaf_level;
  // from this log position the walker answers with leaves of another size
  int leaf_switch_at;
  int leaf_level_after;
  longint unsigned phys_offset;
  int user_mode;
  int lazy_pages;
  int lazy_access;
  rand int ptw_lat_max;
  rand int ptw_ready_pct;

  // back end
  rand int stall_pct;
  // a stall, once started, lasts 1 to stall_burst cycles (0: drawn per cycle)
  int stall_burst;
  rand int redirect_delay_max;
  rand int commit_delay_max;
  int inject_permille;
  int csr_pct;
  // redirects at control transfers that were predicted right
  int replay_permille;

  // run control
  int perf_decode;
  int perf_redirect;
  // fewest slow-path redirects that make a redirect figure
  int perf_redirect_min;
  int perf_prefetch;
  int perf_warm;
  // cuctrl bit 0 written to 0 after every reset
  int uop_cache_off;
  int expect_faults;
  longint unsigned expect_second_fault;
  int steady_start;
  int steady_end;
  int reset_cycles;
  int resets_mid;
  int reset_first_access;
  int max_cycles;
  int watchdog;

  constraint l2_c {
    l2_lat_min inside {[2 : 12]};
    l2_lat_max inside {[l2_lat_min : 80]};
    l2_ar_ready_pct inside {[40 : 100]};
    l2_r_gap_pct inside {[0 : 30]};
    l2_fixed dist {
      0 := 7,
      1 := 1
    };
  }

  constraint inval_c {
    inval_pct inside {[0 : 3]};
    inval_race_pct inside {[20 : 80]};
  }

  constraint ptw_c {
    ptw_lat_max inside {[1 : 40]};
    ptw_ready_pct inside {[30 : 100]};
  }

  constraint backend_c {
    stall_pct inside {[0 : 40]};
    redirect_delay_max inside {[0 : 12]};
    commit_delay_max inside {[0 : 30]};
  }

  function new();
    seed = 1;
    l2_err_lines = 0;
    inval_race_young = 0;
    inval_every_fill = 0;
    inval_ahead = 0;
    check_behind_miss = 0;
    pmp_setup = 0;
    pmp_priv = 1;
    pmp_stop_at = 0;
    paging_mode = 0;
    leaf_level = 0;
    leaf_switch_at = 0;
    leaf_level_after = 0;
    phys_offset = 0;
    user_mode = 0;
    lazy_pages = 0;
    lazy_access = 0;
    stall_burst = 0;
    inject_permille = 0;
    csr_pct = 0;
    replay_permille = 0;
    perf_decode = 0;
    perf_redirect = 0;
    perf_redirect_min = 1;
    perf_prefetch = 0;
    perf_warm = 0;
    uop_cache_off = 0;
    expect_faults = 0;
    expect_second_fault = 0;
    steady_start = 0;
    steady_end = 0;
    reset_cycles = 0;
    resets_mid = 0;
    reset_first_access = 0;
    max_cycles = 200000;
    watchdog = 5000;
  endfunction

  function void get_int(string name, ref int value);
    int v;
    if ($value$plusargs({name, "=%d"}, v)) value = v;
  endfunction

  function void get_bit(string name, ref bit value);
    int v;
    if ($value$plusargs({name, "=%d"}, v)) value = v != 0;
  endfunction

  function void setup();
    int v;
    if ($value$plusargs("seed=%d", v)) seed = v;
    this.srandom(seed);
    if (!this.randomize()) $fatal(1, "configuration constraints failed");
    get_int("l2_lat_min", l2_lat_min);
    get_int("l2_lat_max", l2_lat_max);
    get_bit("l2_fixed", l2_fixed);
    get_bit("l2_ooo", l2_ooo);
    get_bit("l2_interleave", l2_interleave);
    get_int("l2_ar_ready_pct", l2_ar_ready_pct);
    get_int("l2_r_gap_pct", l2_r_gap_pct);
    get_int("l2_err_lines", l2_err_lines);
    get_int("inval_pct", inval_pct);
    get_int("inval_race_pct", inval_race_pct);
    get_int("inval_race_young", inval_race_young);
    get_int("inval_every_fill", inval_every_fill);
    get_int("inval_ahead", inval_ahead);
    get_int("check_behind_miss", check_behind_miss);
    get_int("pmp_setup", pmp_setup);
    get_int("pmp_priv", pmp_priv);
    if ($value$plusargs("pmp_stop_at=%h", pmp_stop_at)) begin
    end
    get_int("paging_mode", paging_mode);
    get_int("leaf_level", leaf_level);
    get_int("leaf_switch_at", leaf_switch_at);
    get_int("leaf_level_after", leaf_level_after);
    if ($value$plusargs("phys_offset=%h", phys_offset)) begin
    end
    get_int("user_mode", user_mode);
    get_int("lazy_pages", lazy_pages);
    get_int("lazy_access", lazy_access);
    get_int("ptw_lat_max", ptw_lat_max);
    get_int("ptw_ready_pct", ptw_ready_pct);
    get_int("stall_pct", stall_pct);
    get_int("stall_burst", stall_burst);
    get_int("redirect_delay_max", redirect_delay_max);
    get_int("commit_delay_max", commit_delay_max);
    get_int("inject_permille", inject_permille);
    get_int("csr_pct", csr_pct);
    get_int("replay_permille", replay_permille);
    get_int("perf_decode", perf_decode);
    get_int("perf_redirect", perf_redirect);
    get_int("perf_redirect_min", perf_redirect_min);
    get_int("perf_prefetch", perf_prefetch);
    get_int("perf_warm", perf_warm);
    get_int("uop_cache_off", uop_cache_off);
    get_int("expect_faults", expect_faults);
    if ($value$plusargs("expect_second_fault=%h", expect_second_fault)) begin
    end
    get_int("steady_start", steady_start);
    get_int("steady_end", steady_end);
    get_int("reset_cycles", reset_cycles);
    get_int("resets_mid", resets_mid);
    get_int("reset_first_access", reset_first_access);
    get_int("max_cycles", max_cycles);
    get_int("watchdog", watchdog);

    // measurements run on a quiet system
    if (perf_decode != 0 || perf_redirect != 0 || perf_prefetch != 0) begin
      stall_pct = 0;
      inval_pct = 0;
      inject_permille = 0;
      replay_permille = 0;
      csr_pct = 0;
    end
    if (l2_fixed) begin
      l2_lat_min = 20;
      l2_lat_max = 20;
      l2_ooo = 0;
      l2_interleave = 0;
      l2_ar_ready_pct = 100;
      l2_r_gap_pct = 0;
    end
  endfunction

  function void show();
    $display("config: seed %0d l2 %0d..%0d fixed %0d ooo %0d interleave %0d ar %0d%% gap %0d%%",
             seed, l2_lat_min, l2_lat_max, l2_fixed, l2_ooo, l2_interleave, l2_ar_ready_pct,
             l2_r_gap_pct);
    $display(
        "config: inval %0d%% race %0d%% errors %0d stall %0d%% redirect delay %0d commit delay %0d",
        inval_pct, inval_race_pct, l2_err_lines, stall_pct, redirect_delay_max, commit_delay_max);
    if (stall_burst != 0) $display("config: stalls of 1 to %0d cycles", stall_burst);
    if (inval_every_fill != 0 || inval_ahead != 0 || inval_race_young != 0)
      $display(
          "config: every fill %0d ahead %0d young %0d%%",
          inval_every_fill,
          inval_ahead,
          inval_race_young
      );
    $display("config: paging %0d leaf %0d offset %h user %0d lazy %0d inject %0d/1000 csr %0d%%",
             paging_mode, leaf_level, phys_offset, user_mode, lazy_pages, inject_permille, csr_pct);
  endfunction

endclass
