// Proof harness of the fetch target queue at a small size

// Inputs are free except for the interface rules below, and cu_ftq_props holds the
// model and the properties. We also follow the one block whose final record is
// still to come, since P3 finishes a block before P2 hands over the next.
module cu_ftq_formal
  import cu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       p2_offer_valid_i,
    input logic       enq_valid_i,
    input ftq_enq_t   enq_i,
    input logic       final_valid_i,
    input ftq_final_t final_i,

    input logic sp_ready_i,
    input logic fast_ready_i,
    input logic uc_enable_i,

    input logic                            p1_valid_i,
    input logic           [VaddrWidth-1:0] p1_start_i,
    input logic                            uc_tags_ready_i,
    input logic                            uc_hit_first_i,
    input logic                            uc_hit_full_i,
    input logic                            cont_valid_i,
    input cont_redirect_t                  cont_i,

    input logic     [FtqIdxWidth-1:0] pf_idx_i,
    input ftq_ptr_t                   rd_ptr_i,
    input squash_t                    squash_i,
    input logic                       resolve_valid_i,
    input ftq_ptr_t                   resolve_ptr_i,
    input resolve_t                   resolve_i,

    input logic    commit_valid_i,
    input commit_t commit_i,
    input logic    train_ready_i
);

  // start bits compared as the tag of a block
  localparam int unsigned TagBits = 4;

  logic                                enq_ready_o;
  ftq_ptr_t                            enq_ptr_o;
  logic                                sp_valid_o;
  logic                                sp_may_valid_o;
  fetch_block_t                        sp_block_o;
  logic                                fast_valid_o;
  logic                                steer_valid_o;
  logic                                steer_fire_o;
  offer_cancel_t                       offer_cancel_o;
  logic                                path_final_valid_o;
  ftq_final_t                          path_final_o;
  logic                                steer_load_o;
  steer_cmp_t                          steer_next_o;
  logic                                uc_lookup_valid_o;
  logic          [     VaddrWidth-1:0] uc_lookup_start_o;
  logic          [PageOffsetWidth-1:0] pf_offset_o;
  logic          [  BlockLenWidth-1:0] pf_len_o;
  trans_t                              pf_trans_o;
  logic                                pf_final_seen_o;
  ftq_ptr_t                            steer_ptr_o;
  ftq_entry_t                          rd_entry_o;
  logic                                train_valid_o;
  train_t                              train_o;
  logic                                ras_commit_valid_o;
  ras_op_e                             ras_commit_op_o;
  logic          [     VaddrWidth-1:0] ras_commit_addr_o;

  cu_ftq dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .p2_offer_valid_i  (p2_offer_valid_i),
      .enq_valid_i       (enq_valid_i),
      .enq_i             (enq_i),
      .enq_ready_o       (enq_ready_o),
      .enq_ptr_o         (enq_ptr_o),
      .final_valid_i     (final_valid_i),
      .final_i           (final_i),
      .sp_valid_o        (sp_valid_o),
      .sp_may_valid_o    (sp_may_valid_o),
      .sp_ready_i        (sp_ready_i),
      .sp_block_o        (sp_block_o),
      .fast_valid_o      (fast_valid_o),
      .fast_ready_i      (fast_ready_i),
      .uc_enable_i       (uc_enable_i),
      .steer_valid_o     (steer_valid_o),
      .steer_fire_o      (steer_fire_o),
      .offer_cancel_o    (offer_cancel_o),
      .path_final_valid_o(path_final_valid_o),
      .path_final_o      (path_final_o),
      .steer_load_o      (steer_load_o),
      .steer_next_o      (steer_next_o),
      .p1_valid_i        (p1_valid_i),
      .p1_start_i        (p1_start_i),
      .uc_lookup_valid_o (uc_lookup_valid_o),
      .uc_lookup_start_o (uc_lookup_start_o),
      .uc_tags_ready_i   (uc_tags_ready_i),
      .uc_hit_first_i    (uc_hit_first_i),
      .uc_hit_full_i     (uc_hit_full_i),
      .cont_valid_i      (cont_valid_i),
      .cont_i            (cont_i),
      .pf_idx_i          (pf_idx_i),
      .pf_offset_o       (pf_offset_o),
      .pf_len_o          (pf_len_o),
      .pf_trans_o        (pf_trans_o),
      .pf_final_seen_o   (pf_final_seen_o),
      .steer_ptr_o       (steer_ptr_o),
      .rd_ptr_i          (rd_ptr_i),
      .rd_entry_o        (rd_entry_o),
      .squash_i          (squash_i),
      .resolve_valid_i   (resolve_valid_i),
      .resolve_ptr_i     (resolve_ptr_i),
      .resolve_i         (resolve_i),
      .commit_valid_i    (commit_valid_i),
      .commit_i          (commit_i),
      .train_valid_o     (train_valid_o),
      .train_o           (train_o),
      .train_ready_i     (train_ready_i),
      .ras_commit_valid_o(ras_commit_valid_o),
      .ras_commit_op_o   (ras_commit_op_o),
      .ras_commit_addr_o (ras_commit_addr_o)
  );

  ftq_ptr_t train_ptr;
  ftq_ptr_t commit_ptr;
  ftq_ptr_t steer_ptr;
  ftq_ptr_t tail_ptr;

  cu_ftq_props #(
      .TagWidth(TagBits)
  ) props (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .p2_offer_valid_i  (p2_offer_valid_i),
      .enq_valid_i       (enq_valid_i),
      .enq_i             (enq_i),
      .enq_ready_o       (enq_ready_o),
      .enq_ptr_o         (enq_ptr_o),
      .final_valid_i     (final_valid_i),
      .final_i           (final_i),
      .sp_valid_o        (sp_valid_o),
      .sp_may_valid_o    (sp_may_valid_o),
      .sp_ready_i        (sp_ready_i),
      .sp_block_o        (sp_block_o),
      .fast_valid_o      (fast_valid_o),
      .fast_ready_i      (fast_ready_i),
      .uc_enable_i       (uc_enable_i),
      .offer_cancel_o    (offer_cancel_o),
      .path_final_valid_o(path_final_valid_o),
      .path_final_o      (path_final_o),
      .steer_load_o      (steer_load_o),
      .steer_next_o      (steer_next_o),
      .p1_valid_i        (p1_valid_i),
      .p1_start_i        (p1_start_i),
      .uc_lookup_valid_o (uc_lookup_valid_o),
      .uc_lookup_start_o (uc_lookup_start_o),
      .uc_tags_ready_i   (uc_tags_ready_i),
      .uc_hit_first_i    (uc_hit_first_i),
      .uc_hit_full_i     (uc_hit_full_i),
      .cont_valid_i      (cont_valid_i),
      .cont_i            (cont_i),
      .steer_ptr_o       (steer_ptr_o),
      .pf_idx_i          (pf_idx_i),
      .pf_len_o          (pf_len_o),
      .pf_final_seen_o   (pf_final_seen_o),
      .squash_i          (squash_i),
      .commit_valid_i    (commit_valid_i),
      .commit_i          (commit_i),
      .train_valid_o     (train_valid_o),
      .train_o           (train_o),
      .train_ready_i     (train_ready_i),
      .train_ptr_o       (train_ptr),
      .commit_ptr_o      (commit_ptr),
      .steer_ptr_model_o (steer_ptr),
      .tail_ptr_o        (tail_ptr)
  );

  // steps from b forward to a
  function automatic int unsigned ftq_dist(ftq_ptr_t a, ftq_ptr_t b);
    int d;
    d = int'(a.idx) - int'(b.idx) + ((a.wrap != b.wrap) ? FtqDepth : 0);
    if (d < 0) d = d + 2 * FtqDepth;
    return d;
  endfunction

  int unsigned commit_age;
  int unsigned steer_age;
  int unsigned tail_age;
  ftq_ptr_t    keep_next;
  ftq_ptr_t    steer_after_ptr;
  assign commit_age = ftq_dist(commit_ptr, train_ptr);
  assign steer_age = ftq_dist(steer_ptr, train_ptr);
  assign tail_age = ftq_dist(tail_ptr, train_ptr);
  assign keep_next = ftq_inc(squash_i.keep_ptr);
  assign steer_after_ptr = ftq_inc(steer_ptr);

  // ---------------------------------------------------------------------------
  // Pending final record
  // ---------------------------------------------------------------------------
  logic     init_q = 1'b1;
  logic     pending_valid_q;
  ftq_ptr_t pending_ptr_q;
  logic     squashed_q;
  logic     tags_lost_q;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
      pending_ptr_q   <= '0;
      squashed_q      <= 1'b0;
      tags_lost_q     <= 1'b0;
    end else begin
      if (final_valid_i) begin
        pending_valid_q <= 1'b0;
      end
      if (squash_i.valid) begin
        if (pending_valid_q && ftq_younger(pending_ptr_q, squash_i.keep_ptr)) begin
          pending_valid_q <= 1'b0;
        end
      end else if (enq_valid_i && enq_ready_o) begin
        pending_valid_q <= 1'b1;
        pending_ptr_q   <= tail_ptr;
      end
      squashed_q <= squash_i.valid;
      tags_lost_q <= steer_valid_o && !uc_tags_ready_i && !sp_valid_o && !fast_valid_o &&
          !squash_i.valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Interface rules
  // ---------------------------------------------------------------------------
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      // P3 finishes one block before P2 hands over the next, and the predictor
      // restarts in the cycle after a squash
      // the enqueue is the registered P2 valid with the late terms on top
      if (enq_valid_i) begin
        assume (p2_offer_valid_i);
        assume (!pending_valid_q || final_valid_i);
        assume (!squashed_q);
      end
      if (final_valid_i) begin
        assume (pending_valid_q && final_i.ptr == pending_ptr_q);
      end

      // a commit names a steered block with its final record, never one younger
      // than a squash of the same cycle
      if (commit_valid_i) begin
        assume (int'(commit_i.ptr.idx) < FtqDepth);
        assume (ftq_dist(ftq_inc(commit_i.ptr), train_ptr) >= commit_age);
        assume (ftq_dist(ftq_inc(commit_i.ptr), train_ptr) <= steer_age);
        if (pending_valid_q) begin
          assume (ftq_dist(commit_i.ptr, train_ptr) < ftq_dist(pending_ptr_q, train_ptr));
        end
        if (squash_i.valid) begin
          assume (ftq_dist(ftq_inc(commit_i.ptr), train_ptr) <= ftq_dist(keep_next, train_ptr));
        end
      end

      // a squash keeps every committed entry
      if (squash_i.valid) begin
        assume (int'(squash_i.keep_ptr.idx) < FtqDepth);
        assume (ftq_dist(keep_next, train_ptr) >= commit_age);
        assume (ftq_dist(keep_next, train_ptr) <= tail_age);
      end
      if (resolve_valid_i) begin
        assume (int'(resolve_ptr_i.idx) < FtqDepth);
        assume (ftq_dist(resolve_ptr_i, train_ptr) < tail_age);
      end
      if (cont_valid_i) begin
        assume (int'(cont_i.ptr.idx) < FtqDepth);
        assume (ftq_dist(cont_i.ptr, train_ptr) < steer_age);
      end
      // the micro-op cache never reports a hit for a block with a fault
      if (uc_hit_first_i || uc_hit_full_i) begin
        assume (sp_block_o.trans.fault0 == FaultNone && sp_block_o.trans.fault1 == FaultNone);
        assume (!sp_block_o.trans.pmp_deny0 && !sp_block_o.trans.pmp_deny1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability, so that the rules above are not too tight to matter
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      QueueFull : cover (tail_age == FtqDepth);
      BothPaths : cover (sp_valid_o && sp_ready_i && fast_valid_o && fast_ready_i);
      FastAloneMayValid : cover (sp_may_valid_o && fast_valid_o && !sp_valid_o);
      SquashSteered : cover (squash_i.valid && steer_age > ftq_dist(keep_next, train_ptr));
      TrainFull : cover (train_valid_o && train_ready_i && tail_age == FtqDepth);
      TailWraps : cover (tail_ptr.wrap && train_ptr.wrap && commit_age != 0);
      TagsLostThenFast : cover (tags_lost_q && fast_valid_o && fast_ready_i);
      TagsLostThenSlow : cover (tags_lost_q && sp_valid_o && sp_ready_i && !fast_valid_o);
      PrefetchReadsRecord : cover (final_valid_i && final_i.ptr.idx == pf_idx_i && pf_final_seen_o);
      HeadTakenWithRecord :
      cover (steer_age != tail_age && final_valid_i && final_i.ptr == steer_ptr &&
             (sp_valid_o && sp_ready_i || fast_valid_o && fast_ready_i));
      ReadyBlockWaits :
      cover (sp_valid_o && !sp_ready_i && !fast_valid_o && uc_tags_ready_i && uc_lookup_valid_o &&
             uc_lookup_start_o[TagBits-1:0] != sp_block_o.start[TagBits-1:0]);
      P2OfferBoth : cover (sp_valid_o && fast_valid_o && steer_age == tail_age);
      P2OfferSlowOnly : cover (sp_valid_o && !fast_valid_o && steer_age == tail_age && uc_enable_i);
      P2OfferCancelled : cover (sp_valid_o && steer_age == tail_age && !enq_valid_i);
      CancelThenOffer :
      cover (offer_cancel_o.valid && sp_valid_o && sp_block_o.ptr == offer_cancel_o.ptr);
      LookupOfP2 :
      cover (sp_valid_o && steer_after_ptr == tail_ptr && enq_valid_i && uc_lookup_valid_o &&
             uc_lookup_start_o[TagBits-1:0] == enq_i.start[TagBits-1:0] &&
             enq_i.start[TagBits-1:0] != sp_block_o.start[TagBits-1:0]);
    end
  end

endmodule
