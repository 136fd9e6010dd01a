`include "cu_assert.svh"

// Culiacan-IFU top level. The predictor writes one block a cycle into the fetch
// target queue, the steer stage hands blocks in order to the micro-op cache or
// the slow path (cache read, predecode, decode), and the micro-op queue delivers
// up to eight micro-ops a cycle in order. Recovery arbitrates every redirect and
// squashes younger work in all units.
module cu_ifu
  import cu_pkg::*;
  import cu_uc_pkg::*;
#(
    parameter bit UOP_CACHE_EN = 1'b1,
    parameter bit PREFETCH_EN  = 1'b1,
    parameter bit INDIRECT_EN  = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [VaddrWidth-1:0] reset_pc_i,

    // delivery to rename
    output logic [DeliverWidth-1:0] deliver_valid_o,
    output uop_t [DeliverWidth-1:0] deliver_uop_o,
    input  logic                    deliver_ready_i,

    // back-end redirect and commit
    input logic      be_redirect_valid_i,
    input redirect_t be_redirect_i,
    input logic      commit_valid_i,
    input commit_t   commit_i,

    // AXI4 read master to the L2
    output logic    m_axi_arvalid_o,
    input  logic    m_axi_arready_i,
    output axi_ar_t m_axi_ar_o,
    input  logic    m_axi_rvalid_i,
    output logic    m_axi_rready_o,
    input  axi_r_t  m_axi_r_i,

    // line invalidation
    input  logic                  inval_valid_i,
    output logic                  inval_ready_o,
    input  logic [PaddrWidth-1:0] inval_addr_i,

    // page walker
    output logic      ptw_req_valid_o,
    input  logic      ptw_req_ready_i,
    output ptw_req_t  ptw_req_o,
    input  logic      ptw_resp_valid_i,
    input  ptw_resp_t ptw_resp_i,

    // register port
    input  logic      csr_valid_i,
    output logic      csr_ready_o,
    input  csr_req_t  csr_i,
    output logic      csr_resp_valid_o,
    output csr_resp_t csr_resp_o,

    // predictor state of each block at its final prediction
    output logic        trace_valid_o,
    output pred_trace_t trace_o
);

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  // recovery
  squash_t                                              squash;
  logic                                                 restart_valid;
  restart_t                                             restart;
  logic                                                 resolve_valid;
  ftq_ptr_t                                             resolve_ptr;
  resolve_t                                             resolve;
  ftq_ptr_t                                             ftq_rd_ptr;
  ftq_entry_t                                           ftq_rd_entry;
  logic                                                 fencei;
  logic                                                 sfence_valid;
  sfence_t                                              sfence;
  logic                                                 priv_valid;
  priv_e                                                priv_new;

  // predictor and its arrays
  logic                                                 itlb_req_valid;
  itlb_req_t                                            itlb_req;
  logic                                                 itlb_resp_valid;
  trans_t                                               itlb_resp;
  logic                                                 itlb_flush;

  logic                                                 tage_p1_valid;
  logic            [      VaddrWidth-1:0]               tage_p1_pc;
  logic                                                 tage_p1_fire;
  logic                                                 tage_p2_fire;
  logic                                                 tage_flush;
  logic                                                 tage_spec_valid;
  hist_upd_t                                            tage_spec;
  logic                                                 tage_repair_valid;
  hist_ckpt_t                                           tage_repair_ckpt;
  hist_upd_t                                            tage_repair_upd;
  hist_ckpt_t                                           tage_ckpt;
  logic            [        NumSlots-1:0]               tage_p3_taken;
  logic            [        NumSlots-1:0][CtrWidth-1:0] tage_p3_ctr;
  tage_meta_t                                           tage_p3_meta;
  train_t                                               tage_chk;
  logic                                                 tage_chk_load;
  logic                                                 tage_chk_change;
  pred_meta_t                                           tage_chk_meta;
  logic                                                 tage_chk_push;
  logic                                                 tage_wr_valid;
  train_t                                               tage_wr;

  logic                                                 ras_p3_valid;
  ras_op_e                                              ras_p3_op;
  logic            [      VaddrWidth-1:0]               ras_p3_push_addr;
  logic            [      VaddrWidth-1:0]               ras_top_addr;
  ras_ckpt_t                                            ras_ckpt;
  logic                                                 ras_full;
  logic                                                 ras_hold;
  logic            [      VaddrWidth-1:0]               ras_cmp_new_addr;
  logic            [      VaddrWidth-1:0]               ras_cmp_held_addr;
  logic                                                 ras_differs_new;
  logic                                                 ras_differs_held;
  logic                                                 ras_commit_valid;
  ras_op_e                                              ras_commit_op;
  logic            [      VaddrWidth-1:0]               ras_commit_addr;

  // fetch target queue
  logic                                                 p2_offer_valid;
  offer_cancel_t                                        offer_cancel;
  logic                                                 ftq_enq_valid;
  ftq_enq_t                                             ftq_enq;
  logic                                                 ftq_enq_ready;
  ftq_ptr_t                                             ftq_enq_ptr;
  logic                                                 ftq_final_valid;
  logic                                                 p3_choice_valid;
  end_choice_t                                          p3_choice;
  ftq_final_t                                           ftq_final;
  logic                                                 path_final_valid;
  ftq_final_t                                           path_final;
  logic                                                 steer_load;
  steer_cmp_t                                           steer_next;
  logic                                                 train_valid;
  train_t                                               train;
  logic                                                 train_ready;

  // slow path
  logic                                                 sp_valid;
  logic                                                 sp_may_valid;
  logic                                                 sp_ready;
  fetch_block_t                                         sp_block;
  logic                                                 ic_req_valid;
  logic                                                 ic_req_may_valid;
  logic                                                 ic_req_ready;
  ic_req_t                                              ic_req;
  logic                                                 ic_resp_valid;
  ic_resp_t                                             ic_resp;
  logic                                                 ic_flush;
  logic                                                 early_valid;
  early_redirect_t                                      early;
  logic                                                 pd_early_valid;
  early_redirect_t                                      pd_early;
  logic                                                 alloc_valid;
  logic                                                 alloc_ready;
  uopq_alloc_t                                          alloc;
  uopq_ptr_t                                            alloc_slot;
  logic            [   MaxBlockInsns-1:0]               pd_valid;
  pd_insn_t        [   MaxBlockInsns-1:0]               pd_insn;
  logic                                                 pd_ready;
  logic            [DecodeWriteWidth-1:0]               uop_wr_valid;
  uopq_write_t     [DecodeWriteWidth-1:0]               uop_wr;
  logic                                                 cont_valid;
  cont_redirect_t                                       cont;
  ftq_ptr_t                                             alloc_next_ptr;
  logic                                                 pd_fill_valid;
  pd_fill_t                                             pd_fill;
  logic            [                 1:0]               ic_kill_valid;
  uc_kill_set_t                                         ic_kill_set;
  uc_kill_way_t                                         ic_kill_way;

  // fast path
  logic                                                 uc_enable;
  logic                                                 steer_valid;
  logic                                                 steer_fire;
  logic                                                 fast_valid;
  logic                                                 fast_ready;
  logic                                                 uc_lookup_valid;
  logic            [      VaddrWidth-1:0]               uc_lookup_start;
  logic                                                 uc_tags_ready;
  logic                                                 uc_hit_first;
  logic                                                 uc_hit_full;
  logic                                                 uc_cancel_valid;
  ftq_ptr_t                                             uc_cancel_ptr;
  logic                                                 fast_alloc_valid;
  logic                                                 fast_alloc_ready;
  uopq_alloc_t                                          fast_alloc;
  uop_t            [    MaxBlockUops-1:0]               fast_uops;
  logic                                                 fast_end_valid;
  logic            [      VaddrWidth-1:0]               fast_end_pc;
  logic                                                 fast_end_straddle;
  logic                                                 fast_early_valid;
  early_redirect_t                                      fast_early;
  logic                                                 ev_uc_block;
  logic            [                 3:0]               ev_path_switch_q;

  // back-end port registers
  logic                                                 be_q_valid;
  redirect_t                                            be_q;
  logic                                                 commit_q_valid;
  commit_t                                              commit_q;

  // delivery before the redirect gate
  logic            [    DeliverWidth-1:0]               deliver_valid;

  // register unit
  satp_t                                                satp;
  priv_e                                                priv;
  ctrl_t                                                ctrl;
  logic            [       NumEvents-1:0][         3:0] event_inc;
  logic                                                 ev_block;
  logic                                                 ev_override;
  logic                                                 ev_redirect;
  logic            [                 1:0]               ev_ic_miss;
  logic                                                 ev_ic_stall;
  logic                                                 ev_pf_request;
  logic            [                 1:0]               ev_pf_drop;
  logic                                                 ev_pmp_deny;
  logic            [                 3:0]               ev_uops;
  logic                                                 ev_itlb_miss;
  logic                                                 ev_early;
  logic                                                 ev_idle;

  // ---------------------------------------------------------------------------
  // Back-end port registers
  // ---------------------------------------------------------------------------
  // The redirect and the commit are each registered once, so both take effect
  // one cycle after their handshake and keep their order. Recovery acts on the
  // registered redirect as it would on the port's.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      be_q_valid     <= 1'b0;
      commit_q_valid <= 1'b0;
    end else begin
      be_q_valid     <= be_redirect_valid_i;
      commit_q_valid <= commit_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (be_redirect_valid_i) begin
      be_q <= be_redirect_i;
    end
    if (commit_valid_i) begin
      commit_q <= commit_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Prediction
  // ---------------------------------------------------------------------------
  cu_pred #(
      .INDIRECT_EN(INDIRECT_EN)
  ) u_pred (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .reset_pc_i         (reset_pc_i),
      .restart_valid_i    (restart_valid),
      .restart_i          (restart),
      .itlb_req_valid_o   (itlb_req_valid),
      .itlb_req_o         (itlb_req),
      .itlb_resp_valid_i  (itlb_resp_valid),
      .itlb_resp_i        (itlb_resp),
      .itlb_flush_o       (itlb_flush),
      .tage_p1_valid_o    (tage_p1_valid),
      .tage_p1_pc_o       (tage_p1_pc),
      .tage_p1_fire_o     (tage_p1_fire),
      .tage_p2_fire_o     (tage_p2_fire),
      .tage_flush_o       (tage_flush),
      .tage_spec_valid_o  (tage_spec_valid),
      .tage_spec_o        (tage_spec),
      .tage_repair_valid_o(tage_repair_valid),
      .tage_repair_ckpt_o (tage_repair_ckpt),
      .tage_repair_upd_o  (tage_repair_upd),
      .tage_ckpt_i        (tage_ckpt),
      .tage_p3_taken_i    (tage_p3_taken),
      .tage_p3_ctr_i      (tage_p3_ctr),
      .tage_p3_meta_i     (tage_p3_meta),
      .tage_chk_o         (tage_chk),
      .tage_chk_load_o    (tage_chk_load),
      .tage_chk_change_i  (tage_chk_change),
      .tage_chk_meta_i    (tage_chk_meta),
      .tage_chk_push_o    (tage_chk_push),
      .tage_wr_valid_o    (tage_wr_valid),
      .tage_wr_o          (tage_wr),
      .ras_p3_valid_o     (ras_p3_valid),
      .ras_p3_op_o        (ras_p3_op),
      .ras_p3_push_addr_o (ras_p3_push_addr),
      .ras_top_addr_i     (ras_top_addr),
      .ras_ckpt_i         (ras_ckpt),
      .ras_full_i         (ras_full),
      .ras_hold_i         (ras_hold),
      .ras_cmp_new_addr_o (ras_cmp_new_addr),
      .ras_cmp_held_addr_o(ras_cmp_held_addr),
      .ras_differs_new_i  (ras_differs_new),
      .ras_differs_held_i (ras_differs_held),
      .p2_offer_valid_o   (p2_offer_valid),
      .ftq_enq_valid_o    (ftq_enq_valid),
      .ftq_enq_o          (ftq_enq),
      .ftq_enq_ready_i    (ftq_enq_ready),
      .ftq_enq_ptr_i      (ftq_enq_ptr),
      .ftq_final_valid_o  (ftq_final_valid),
      .ftq_final_o        (ftq_final),
      .train_valid_i      (train_valid),
      .train_i            (train),
      .train_ready_o      (train_ready),
      .trace_valid_o      (trace_valid_o),
      .trace_o            (trace_o),
      .ev_block_o         (ev_block),
      .p3_choice_valid_o  (p3_choice_valid),
      .p3_choice_o        (p3_choice),
      .ev_override_o      (ev_override)
  );

  cu_tage u_tage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .p1_valid_i     (tage_p1_valid),
      .p1_pc_i        (tage_p1_pc),
      .p1_fire_i      (tage_p1_fire),
      .p2_fire_i      (tage_p2_fire),
      .flush_i        (tage_flush),
      .spec_valid_i   (tage_spec_valid),
      .spec_i         (tage_spec),
      .repair_valid_i (tage_repair_valid),
      .repair_ckpt_i  (tage_repair_ckpt),
      .repair_upd_i   (tage_repair_upd),
      .restart_valid_i(restart_valid),
      .restart_ckpt_i (restart.hist),
      .restart_upd_i  (restart.hist_upd),
      .ckpt_o         (tage_ckpt),
      .p3_taken_o     (tage_p3_taken),
      .p3_ctr_o       (tage_p3_ctr),
      .p3_meta_o      (tage_p3_meta),
      .chk_i          (tage_chk),
      .chk_load_i     (tage_chk_load),
      .chk_push_i     (tage_chk_push),
      .chk_change_o   (tage_chk_change),
      .chk_meta_o     (tage_chk_meta),
      .wr_valid_i     (tage_wr_valid),
      .wr_i           (tage_wr)
  );

  cu_ras u_ras (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .p3_valid_i         (ras_p3_valid),
      .p3_op_i            (ras_p3_op),
      .p3_push_addr_i     (ras_p3_push_addr),
      .top_addr_o         (ras_top_addr),
      .ckpt_o             (ras_ckpt),
      .full_o             (ras_full),
      .hold_o             (ras_hold),
      .cmp_new_addr_i     (ras_cmp_new_addr),
      .cmp_held_addr_i    (ras_cmp_held_addr),
      .top_differs_new_o  (ras_differs_new),
      .top_differs_held_o (ras_differs_held),
      .restart_valid_i    (restart_valid),
      .restart_ckpt_i     (restart.ras),
      .restart_op_i       (restart.ras_op),
      .restart_push_addr_i(restart.ras_push_addr),
      .commit_valid_i     (ras_commit_valid),
      .commit_op_i        (ras_commit_op),
      .commit_push_addr_i (ras_commit_addr)
  );

  // ---------------------------------------------------------------------------
  // Translation and registers
  // ---------------------------------------------------------------------------
  pmp_cfg_t [PmpEntries-1:0]                   pmp_cfg;
  logic     [PmpEntries-1:0][PmpAddrWidth-1:0] pmp_addr;

  cu_itlb u_itlb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (itlb_req_valid),
      .req_i           (itlb_req),
      .resp_valid_o    (itlb_resp_valid),
      .resp_o          (itlb_resp),
      .flush_i         (itlb_flush),
      .satp_i          (satp),
      .priv_i          (priv),
      .pmp_cfg_i       (pmp_cfg),
      .pmp_addr_i      (pmp_addr),
      .sfence_valid_i  (sfence_valid),
      .sfence_i        (sfence),
      .ptw_req_valid_o (ptw_req_valid_o),
      .ptw_req_ready_i (ptw_req_ready_i),
      .ptw_req_o       (ptw_req_o),
      .ptw_resp_valid_i(ptw_resp_valid_i),
      .ptw_resp_i      (ptw_resp_i),
      .ev_miss_o       (ev_itlb_miss),
      .ev_pmp_deny_o   (ev_pmp_deny)
  );

  assign event_inc[EvBlocks]       = {3'd0, ev_block};
  assign event_inc[EvOverrides]    = {3'd0, ev_override};
  assign event_inc[EvRedirects]    = {3'd0, ev_redirect};
  assign event_inc[EvIcacheMiss]   = {2'd0, ev_ic_miss};
  assign event_inc[EvUops]         = be_q_valid ? '0 : ev_uops;
  assign event_inc[EvItlbMiss]     = {3'd0, ev_itlb_miss};
  assign event_inc[EvEarlyRedir]   = {3'd0, ev_early};
  assign event_inc[EvDeliverIdle]  = {3'd0, ev_idle || (deliver_ready_i && be_q_valid)};
  assign event_inc[EvUcBlocks]     = {3'd0, ev_uc_block};
  assign event_inc[EvPathSwitch]   = ev_path_switch_q;
  assign event_inc[EvIcacheStall]  = {3'd0, ev_ic_stall};
  assign event_inc[EvPrefetchReq]  = {3'd0, ev_pf_request};
  assign event_inc[EvPrefetchDrop] = {2'd0, ev_pf_drop};
  assign event_inc[EvPmpDeny]      = {3'd0, ev_pmp_deny};
  assign event_inc[EvReserved14]   = '0;
  assign event_inc[EvReserved15]   = '0;

  cu_csr #(
      .UOP_CACHE_EN(UOP_CACHE_EN),
      .PREFETCH_EN (PREFETCH_EN)
  ) u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .csr_valid_i     (csr_valid_i),
      .csr_ready_o     (csr_ready_o),
      .csr_i           (csr_i),
      .csr_resp_valid_o(csr_resp_valid_o),
      .csr_resp_o      (csr_resp_o),
      .priv_valid_i    (priv_valid),
      .priv_i          (priv_new),
      .satp_o          (satp),
      .priv_o          (priv),
      .ctrl_o          (ctrl),
      .pmp_cfg_o       (pmp_cfg),
      .pmp_addr_o      (pmp_addr),
      .event_inc_i     (event_inc)
  );

  // ---------------------------------------------------------------------------
  // Fetch target queue and recovery
  // ---------------------------------------------------------------------------
  logic     [    FtqIdxWidth-1:0] pf_idx;
  logic     [PageOffsetWidth-1:0] pf_offset;
  logic     [  BlockLenWidth-1:0] pf_len;
  trans_t                         pf_trans;
  logic                           pf_final_seen;
  ftq_ptr_t                       steer_ptr;

  cu_ftq u_ftq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .p2_offer_valid_i  (p2_offer_valid),
      .enq_valid_i       (ftq_enq_valid),
      .enq_i             (ftq_enq),
      .enq_ready_o       (ftq_enq_ready),
      .enq_ptr_o         (ftq_enq_ptr),
      .final_valid_i     (ftq_final_valid),
      .final_i           (ftq_final),
      .sp_valid_o        (sp_valid),
      .sp_may_valid_o    (sp_may_valid),
      .sp_ready_i        (sp_ready),
      .sp_block_o        (sp_block),
      .pf_idx_i          (pf_idx),
      .pf_offset_o       (pf_offset),
      .pf_len_o          (pf_len),
      .pf_trans_o        (pf_trans),
      .pf_final_seen_o   (pf_final_seen),
      .steer_ptr_o       (steer_ptr),
      .fast_valid_o      (fast_valid),
      .fast_ready_i      (fast_ready),
      .steer_valid_o     (steer_valid),
      .steer_fire_o      (steer_fire),
      .uc_enable_i       (uc_enable),
      .offer_cancel_o    (offer_cancel),
      .path_final_valid_o(path_final_valid),
      .path_final_o      (path_final),
      .steer_load_o      (steer_load),
      .steer_next_o      (steer_next),
      .p1_valid_i        (tage_p1_valid),
      .p1_start_i        (tage_p1_pc),
      .uc_lookup_valid_o (uc_lookup_valid),
      .uc_lookup_start_o (uc_lookup_start),
      .uc_tags_ready_i   (uc_tags_ready),
      .uc_hit_first_i    (uc_hit_first),
      .uc_hit_full_i     (uc_hit_full),
      .cont_valid_i      (cont_valid),
      .cont_i            (cont),
      .rd_ptr_i          (ftq_rd_ptr),
      .rd_entry_o        (ftq_rd_entry),
      .squash_i          (squash),
      .resolve_valid_i   (resolve_valid),
      .resolve_ptr_i     (resolve_ptr),
      .resolve_i         (resolve),
      .commit_valid_i    (commit_q_valid),
      .commit_i          (commit_q),
      .train_valid_o     (train_valid),
      .train_o           (train),
      .train_ready_i     (train_ready),
      .ras_commit_valid_o(ras_commit_valid),
      .ras_commit_op_o   (ras_commit_op),
      .ras_commit_addr_o (ras_commit_addr)
  );

  cu_early_arb u_early_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slow_valid_i (pd_early_valid),
      .slow_i       (pd_early),
      .fast_valid_i (fast_early_valid),
      .fast_i       (fast_early),
      .squash_i     (squash),
      .early_valid_o(early_valid),
      .early_o      (early)
  );

  cu_recovery u_recovery (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .be_redirect_valid_i(be_q_valid),
      .be_redirect_i      (be_q),
      .early_valid_i      (early_valid),
      .early_i            (early),
      .cont_valid_i       (cont_valid),
      .cont_i             (cont),
      .ftq_rd_ptr_o       (ftq_rd_ptr),
      .ftq_rd_entry_i     (ftq_rd_entry),
      .squash_o           (squash),
      .restart_valid_o    (restart_valid),
      .restart_o          (restart),
      .resolve_valid_o    (resolve_valid),
      .resolve_ptr_o      (resolve_ptr),
      .resolve_o          (resolve),
      .fencei_o           (fencei),
      .sfence_valid_o     (sfence_valid),
      .sfence_o           (sfence),
      .priv_valid_o       (priv_valid),
      .priv_o             (priv_new),
      .ev_redirect_o      (ev_redirect),
      .ev_early_o         (ev_early)
  );

  // ---------------------------------------------------------------------------
  // Slow path
  // ---------------------------------------------------------------------------
  logic                     pf_probe_valid;
  logic                     pf_probe_ready;
  logic [LineAddrWidth-1:0] pf_probe_line;
  logic                     pf_probe_issue;

  cu_icache u_icache (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fetch_req_valid_i (ic_req_valid),
      .fetch_may_valid_i (ic_req_may_valid),
      .fetch_req_ready_o (ic_req_ready),
      .fetch_req_i       (ic_req),
      .fetch_resp_valid_o(ic_resp_valid),
      .fetch_resp_o      (ic_resp),
      .fetch_flush_i     (ic_flush),
      .inval_valid_i     (inval_valid_i),
      .inval_ready_o     (inval_ready_o),
      .inval_addr_i      (inval_addr_i),
      .fencei_i          (fencei),
      .pf_valid_i        (pf_probe_valid),
      .pf_ready_o        (pf_probe_ready),
      .pf_line_i         (pf_probe_line),
      .pf_issue_o        (pf_probe_issue),
      .kill_valid_o      (ic_kill_valid),
      .kill_set_o        (ic_kill_set),
      .kill_way_o        (ic_kill_way),
      .m_axi_arvalid_o   (m_axi_arvalid_o),
      .m_axi_arready_i   (m_axi_arready_i),
      .m_axi_ar_o        (m_axi_ar_o),
      .m_axi_rvalid_i    (m_axi_rvalid_i),
      .m_axi_rready_o    (m_axi_rready_o),
      .m_axi_r_i         (m_axi_r_i),
      .ev_miss_o         (ev_ic_miss),
      .ev_stall_o        (ev_ic_stall)
  );

  // ---------------------------------------------------------------------------
  // Prefetcher
  // ---------------------------------------------------------------------------
  if (PREFETCH_EN) begin : gen_prefetch
    cu_prefetch u_prefetch (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .enable_i        (ctrl.prefetch_en),
        .ftq_idx_o       (pf_idx),
        .ftq_offset_i    (pf_offset),
        .ftq_len_i       (pf_len),
        .ftq_trans_i     (pf_trans),
        .ftq_final_seen_i(pf_final_seen),
        .steer_ptr_i     (steer_ptr),
        .tail_ptr_i      (ftq_enq_ptr),
        .squash_i        (squash),
        .inval_fire_i    (inval_valid_i && inval_ready_o),
        .inval_line_i    (inval_addr_i[PaddrWidth-1:LineOffsetWidth]),
        .fencei_i        (fencei),
        .probe_valid_o   (pf_probe_valid),
        .probe_ready_i   (pf_probe_ready),
        .probe_line_o    (pf_probe_line),
        .probe_issue_i   (pf_probe_issue),
        .ev_request_o    (ev_pf_request),
        .ev_drop_o       (ev_pf_drop)
    );
  end else begin : gen_no_prefetch
    // the FTQ read port and the probe result go unread
    logic unused_prefetch;
    assign unused_prefetch = ^{pf_offset, pf_len, pf_trans, pf_final_seen, steer_ptr,
                               pf_probe_ready, pf_probe_issue};
    assign pf_idx = '0;
    assign pf_probe_valid = 1'b0;
    assign pf_probe_line = '0;
    assign ev_pf_request = 1'b0;
    assign ev_pf_drop = '0;
  end

  cu_predecode u_predecode (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .blk_valid_i        (sp_valid),
      .blk_may_valid_i    (sp_may_valid),
      .blk_ready_o        (sp_ready),
      .blk_i              (sp_block),
      .final_valid_i      (path_final_valid),
      .final_i            (path_final),
      .squash_i           (squash),
      .cancel_valid_i     (uc_cancel_valid),
      .cancel_ptr_i       (uc_cancel_ptr),
      .offer_cancel_i     (offer_cancel),
      .kill_valid_i       (ic_kill_valid),
      .kill_set_i         (ic_kill_set),
      .kill_way_i         (ic_kill_way),
      .ic_req_valid_o     (ic_req_valid),
      .ic_req_may_valid_o (ic_req_may_valid),
      .ic_req_ready_i     (ic_req_ready),
      .ic_req_o           (ic_req),
      .ic_resp_valid_i    (ic_resp_valid),
      .ic_resp_i          (ic_resp),
      .ic_flush_o         (ic_flush),
      .alloc_valid_o      (alloc_valid),
      .alloc_ready_i      (alloc_ready),
      .alloc_o            (alloc),
      .alloc_slot_i       (alloc_slot),
      .alloc_next_ptr_i   (alloc_next_ptr),
      .insn_valid_o       (pd_valid),
      .insn_o             (pd_insn),
      .insn_ready_i       (pd_ready),
      .early_valid_o      (pd_early_valid),
      .early_o            (pd_early),
      .fill_valid_o       (pd_fill_valid),
      .fill_o             (pd_fill),
      .fast_end_valid_i   (fast_end_valid),
      .fast_end_pc_i      (fast_end_pc),
      .fast_end_straddle_i(fast_end_straddle)
  );

  cu_decode u_decode (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .insn_valid_i(pd_valid),
      .insn_i      (pd_insn),
      .insn_ready_o(pd_ready),
      .squash_i    (squash),
      .wr_valid_o  (uop_wr_valid),
      .wr_o        (uop_wr)
  );

  // ---------------------------------------------------------------------------
  // Micro-op cache
  // ---------------------------------------------------------------------------
  assign uc_enable = UOP_CACHE_EN && ctrl.uop_cache_en;

  if (UOP_CACHE_EN) begin : g_uc
    // fill unit requests into the arrays
    logic              fill_tag_req_valid;
    uc_index_t         fill_tag_req;
    logic              fill_tag_req_ready;
    logic              fill_tag_rsp_valid;
    uc_tag_rsp_t       fill_tag_rsp;
    logic              fill_inv_valid;
    uc_inv_t           fill_inv;
    logic              fill_wr_valid;
    uc_fill_wr_t       fill_wr;
    logic              fill_wr_ready;
    uc_touch_t   [1:0] uc_touch;

    cu_uc u_uc (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .enable_i            (uc_enable),
        .lookup_valid_i      (uc_lookup_valid),
        .lookup_start_i      (uc_lookup_start),
        .steer_valid_i       (steer_valid),
        .steer_block_i       (sp_block),
        .steer_fire_i        (steer_fire),
        .steer_load_i        (steer_load),
        .steer_next_i        (steer_next),
        .p1_fire_i           (tage_p1_fire),
        .p1_offset_i         (tage_p1_pc[PageOffsetWidth-1:1]),
        .p2_trans_i          (ftq_enq.trans),
        .p2_len_i            (ftq_enq.len),
        .tags_ready_o        (uc_tags_ready),
        .hit_first_o         (uc_hit_first),
        .hit_full_o          (uc_hit_full),
        .fast_valid_i        (fast_valid),
        .fast_ready_o        (fast_ready),
        .cancel_valid_o      (uc_cancel_valid),
        .cancel_ptr_o        (uc_cancel_ptr),
        .offer_cancel_i      (offer_cancel),
        .p3_choice_valid_i   (p3_choice_valid),
        .p3_choice_i         (p3_choice),
        .final_valid_i       (path_final_valid),
        .final_i             (path_final),
        .squash_i            (squash),
        .alloc_valid_o       (fast_alloc_valid),
        .alloc_ready_i       (fast_alloc_ready),
        .alloc_o             (fast_alloc),
        .alloc_uops_o        (fast_uops),
        .alloc_next_ptr_i    (alloc_next_ptr),
        .end_valid_o         (fast_end_valid),
        .end_pc_o            (fast_end_pc),
        .end_straddle_o      (fast_end_straddle),
        .early_valid_o       (fast_early_valid),
        .early_o             (fast_early),
        .kill_valid_i        (ic_kill_valid),
        .kill_set_i          (ic_kill_set),
        .kill_way_i          (ic_kill_way),
        .fencei_i            (fencei),
        .fill_tag_req_valid_i(fill_tag_req_valid),
        .fill_tag_req_i      (fill_tag_req),
        .fill_tag_req_ready_o(fill_tag_req_ready),
        .fill_tag_rsp_valid_o(fill_tag_rsp_valid),
        .fill_tag_rsp_o      (fill_tag_rsp),
        .fill_inv_valid_i    (fill_inv_valid),
        .fill_inv_i          (fill_inv),
        .fill_wr_valid_i     (fill_wr_valid),
        .fill_wr_i           (fill_wr),
        .fill_wr_ready_o     (fill_wr_ready),
        .touch_o             (uc_touch),
        .ev_block_o          (ev_uc_block)
    );

    cu_uc_fill u_fill (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .enable_i       (uc_enable),
        .pd_fill_valid_i(pd_fill_valid),
        .pd_fill_i      (pd_fill),
        .uop_wr_valid_i (uop_wr_valid),
        .uop_wr_i       (uop_wr),
        .kill_valid_i   (ic_kill_valid),
        .kill_set_i     (ic_kill_set),
        .kill_way_i     (ic_kill_way),
        .fencei_i       (fencei),
        .squash_i       (squash),
        .tag_req_valid_o(fill_tag_req_valid),
        .tag_req_o      (fill_tag_req),
        .tag_req_ready_i(fill_tag_req_ready),
        .tag_rsp_valid_i(fill_tag_rsp_valid),
        .tag_rsp_i      (fill_tag_rsp),
        .inv_valid_o    (fill_inv_valid),
        .inv_o          (fill_inv),
        .wr_valid_o     (fill_wr_valid),
        .wr_o           (fill_wr),
        .wr_ready_i     (fill_wr_ready),
        .touch_i        (uc_touch)
    );
  end else begin : g_no_uc
    // every block takes the slow path
    assign uc_tags_ready     = 1'b1;
    assign uc_hit_first      = 1'b0;
    assign uc_hit_full       = 1'b0;
    assign fast_ready        = 1'b0;
    assign uc_cancel_valid   = 1'b0;
    assign uc_cancel_ptr     = '0;
    assign fast_alloc_valid  = 1'b0;
    assign fast_alloc        = '0;
    assign fast_uops         = '0;
    assign fast_end_valid    = 1'b0;
    assign fast_end_pc       = '0;
    assign fast_end_straddle = 1'b0;
    assign fast_early_valid  = 1'b0;
    assign fast_early        = '0;
    assign ev_uc_block       = 1'b0;

    logic unused_uc;
    assign unused_uc = ^{uc_enable, uc_lookup_valid, uc_lookup_start, steer_valid, steer_fire,
                         steer_load, steer_next, fast_valid, fast_alloc_ready, ic_kill_valid,
                         ic_kill_set, ic_kill_way, pd_fill_valid, pd_fill, p3_choice_valid,
                         p3_choice};
  end

  // ---------------------------------------------------------------------------
  // Micro-op queue
  // ---------------------------------------------------------------------------
  cu_uopq u_uopq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid),
      .alloc_ready_o  (alloc_ready),
      .alloc_i        (alloc),
      .alloc_slot_o   (alloc_slot),
      .fast_valid_i   (fast_alloc_valid),
      .fast_ready_o   (fast_alloc_ready),
      .fast_i         (fast_alloc),
      .fast_uops_i    (fast_uops),
      .wr_valid_i     (uop_wr_valid),
      .wr_i           (uop_wr),
      .squash_i       (squash),
      .cont_valid_o   (cont_valid),
      .cont_o         (cont),
      .next_ptr_o     (alloc_next_ptr),
      .deliver_valid_o(deliver_valid),
      .deliver_uop_o  (deliver_uop_o),
      .deliver_ready_i(deliver_ready_i),
      .ev_uops_o      (ev_uops),
      .ev_idle_o      (ev_idle)
  );

  // Nothing is delivered while the registered back-end redirect takes effect:
  // every micro-op in the queue then belongs to the path it squashes.
  assign deliver_valid_o = deliver_valid & {DeliverWidth{!be_q_valid}};

  // ---------------------------------------------------------------------------
  // Path switches
  // ---------------------------------------------------------------------------
  // We count where a delivered micro-op comes from the other path than the one
  // delivered before it, so a block handed to both paths counts for the path that
  // wrote it. The count is registered on its way to the counter.
  logic       last_from_uc_q;
  logic       last_known_q;
  logic [3:0] path_switches;

  always_comb begin
    logic from_uc;
    logic known;
    from_uc = last_from_uc_q;
    known = last_known_q;
    path_switches = '0;
    for (int lane = 0; lane < DeliverWidth; lane++) begin
      if (deliver_valid_o[lane] && deliver_ready_i) begin
        if (known && (deliver_uop_o[lane].from_uc != from_uc)) begin
          path_switches = path_switches + 1'b1;
        end
        from_uc = deliver_uop_o[lane].from_uc;
        known   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_from_uc_q   <= 1'b0;
      last_known_q     <= 1'b0;
      ev_path_switch_q <= '0;
    end else begin
      ev_path_switch_q <= path_switches;
      if (deliver_ready_i && deliver_valid_o[0]) begin
        last_known_q <= 1'b1;
      end
      for (int lane = 0; lane < DeliverWidth; lane++) begin
        if (deliver_valid_o[lane] && deliver_ready_i) begin
          last_from_uc_q <= deliver_uop_o[lane].from_uc;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port checks
  // ---------------------------------------------------------------------------
  // No output sees rst_ni directly, to keep the unbuffered reset net out of the
  // port paths. Ready and valid outputs come from flops that reset clears.
`ifndef CU_SYNTHESIS
  // A reset that is low from power-up has no falling edge, so the model's flops
  // clear only at the first rising edge. The ports are undefined before that
  // edge, and the values it samples are left out of QuietInReset.
  logic clock_seen;

  initial clock_seen = 1'b0;

  always @(posedge clk_i) begin
    clock_seen <= 1'b1;
  end
`endif

  `CU_ASSERT(DeliverContiguous, $onehot0(deliver_valid_o + 1'b1))
  `CU_ASSERT(
      QuietInReset,
      (!rst_ni && clock_seen) |-> !(inval_ready_o || csr_ready_o || m_axi_rready_o || m_axi_arvalid_o || ptw_req_valid_o || csr_resp_valid_o || trace_valid_o || (|deliver_valid_o)),
      clk_i, 1'b1)
  `CU_ASSERT(NoDeliveryWhileRedirecting, be_q_valid |-> (deliver_valid_o == '0))
  `CU_COVER(CoverPathSwitch, path_switches != '0)
  `CU_COVER(CoverTwoPathSwitches, path_switches > 4'd1)
  `CU_ASSERT_STABLE_HS(ArStable, m_axi_arvalid_o, m_axi_arready_i, m_axi_ar_o)
  `CU_ASSERT_STABLE_HS(PtwReqStable, ptw_req_valid_o, ptw_req_ready_i, ptw_req_o)

  // the build options for units not yet present are accepted and have no effect
  logic unused_build;
  assign unused_build = ctrl.uop_cache_en ^ ctrl.prefetch_en;

endmodule
