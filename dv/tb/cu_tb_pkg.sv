// Testbench classes of the fetch unit
package cu_tb_pkg;
  import cu_pkg::*;

  `include "cu_rng.svh"
  `include "cu_tb_cfg.svh"
  `include "cu_mem_image.svh"
  `include "cu_commit_log.svh"
  `include "cu_ref_model.svh"
  `include "cu_l2_model.svh"
  `include "cu_ptw_model.svh"
  `include "cu_coverage.svh"
  `include "cu_trace_checker.svh"
  `include "cu_csr_agent.svh"
  `include "cu_addr_spaces.svh"
  `include "cu_pmp_agent.svh"
  `include "cu_backend.svh"
  `include "cu_fast_monitor.svh"
  `include "cu_cut_checker.svh"
  `include "cu_row_race.svh"
  `include "cu_offer_monitor.svh"
  `include "cu_line_checker.svh"
  `include "cu_env.svh"
endpackage
