`include "cu_assert.svh"

// Next-fetch predictor. P0 picks the next block start, P1 looks it up in the
// micro-BTB and reads the BTB, direction and ITLB arrays, P2 compares tags and
// enqueues the block with the micro-BTB's guess, and P3 forms the final
// prediction from the BTB, the direction predictor and the return stack. When
// the final prediction differs from the guess we correct the FTQ entry, drop
// P1 and P2 and restart P0 at the final target, which costs two bubbles.
module cu_pred
  import cu_pkg::*;
  import cu_pred_pkg::*;
#(
    parameter bit INDIRECT_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [VaddrWidth-1:0] reset_pc_i,

    // The history and return-stack parts of a restart go straight to cu_tage
    // and cu_ras, so only the address and the canonical flag are read here.
    input logic     restart_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input restart_t restart_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      itlb_req_valid_o,
    output itlb_req_t itlb_req_o,
    input  logic      itlb_resp_valid_i,
    input  trans_t    itlb_resp_i,
    output logic      itlb_flush_o,

    output logic                        tage_p1_valid_o,
    output logic       [VaddrWidth-1:0] tage_p1_pc_o,
    output logic                        tage_p1_fire_o,
    output logic                        tage_p2_fire_o,
    output logic                        tage_flush_o,
    output logic                        tage_spec_valid_o,
    output hist_upd_t                   tage_spec_o,
    output logic                        tage_repair_valid_o,
    output hist_ckpt_t                  tage_repair_ckpt_o,
    output hist_upd_t                   tage_repair_upd_o,
    input  hist_ckpt_t                  tage_ckpt_i,

    input logic       [NumSlots-1:0]               tage_p3_taken_i,
    input logic       [NumSlots-1:0][CtrWidth-1:0] tage_p3_ctr_i,
    input tage_meta_t                              tage_p3_meta_i,

    output train_t     tage_chk_o,
    output logic       tage_chk_load_o,
    input  logic       tage_chk_change_i,
    input  pred_meta_t tage_chk_meta_i,
    output logic       tage_chk_push_o,
    output logic       tage_wr_valid_o,
    output train_t     tage_wr_o,

    output logic                       ras_p3_valid_o,
    output ras_op_e                    ras_p3_op_o,
    output logic      [VaddrWidth-1:0] ras_p3_push_addr_o,
    input  logic      [VaddrWidth-1:0] ras_top_addr_i,
    input  ras_ckpt_t                  ras_ckpt_i,
    input  logic                       ras_full_i,
    input  logic                       ras_hold_i,
    output logic      [VaddrWidth-1:0] ras_cmp_new_addr_o,
    output logic      [VaddrWidth-1:0] ras_cmp_held_addr_o,
    input  logic                       ras_differs_new_i,
    input  logic                       ras_differs_held_i,

    output logic       p2_offer_valid_o,
    output logic       ftq_enq_valid_o,
    output ftq_enq_t   ftq_enq_o,
    input  logic       ftq_enq_ready_i,
    input  ftq_ptr_t   ftq_enq_ptr_i,
    output logic       ftq_final_valid_o,
    output ftq_final_t ftq_final_o,

    // the block in P3 and its BTB entry, for the fast path's end choice
    output logic        p3_choice_valid_o,
    output end_choice_t p3_choice_o,

    input  logic   train_valid_i,
    input  train_t train_i,
    output logic   train_ready_o,

    output logic        trace_valid_o,
    output pred_trace_t trace_o,

    output logic ev_block_o,
    output logic ev_override_o
);

  // ---------------------------------------------------------------------------
  // Stage control
  // ---------------------------------------------------------------------------
  logic                         boot_q;
  logic                         noncanonical_q;

  logic                         p1_valid_q;
  logic                         p2_valid_q;
  logic                         p3_valid_q;

  logic                         p1_fire;
  logic                         p2_fire;
  logic                         p3_done;
  logic                         p3_stall;
  logic                         p3_block;
  logic                         p3_override;
  logic                         differs;
  logic                         flush;
  logic                         grant;
  logic                         p1_idle;
  logic                         trans_ready;

  logic                         btb_wr_valid;
  logic       [BtbSetWidth-1:0] btb_wr_set;
  logic       [BtbWayWidth-1:0] btb_wr_way;
  logic                         btb_wr_entry_valid;
  btb_entry_t                   btb_wr_entry;
  logic       [BtbSetWidth-1:0] vld_set;
  logic       [    BtbWays-1:0] vld;

  assign flush   = restart_valid_i || p3_override;
  assign p3_done = p3_valid_q && !p3_stall && !restart_valid_i;
  assign p2_fire = ftq_enq_valid_o && ftq_enq_ready_i;
  // P1 would not move this cycle whatever the update buffer does
  assign p1_idle = !p1_valid_q || flush || (p2_valid_q && !p2_fire);
  assign p1_fire = p1_valid_q && !p1_idle && !grant;

  // P1 holds the first block after a restart or an override
  logic p1_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_fresh_q <= 1'b0;
    end else begin
      p1_fresh_q <= flush;
    end
  end

  // ---------------------------------------------------------------------------
  // P1: micro-BTB guess
  // ---------------------------------------------------------------------------
  logic        [   VaddrWidth-1:0]                 p1_pc_q;
  logic        [NearHighWidth-1:0]                 p1_high_inc;
  logic                                            ubtb_hit;
  logic        [ UbtbIdxWidth-1:0]                 ubtb_idx;
  block_pred_t                                     ubtb_pred;
  block_pred_t                                     p1_guess;
  logic        [     NumSlots-1:0][VaddrWidth-1:0] p1_branch_pc;
  logic        [PageOffsetWidth:0]                 p1_reach;

  // final prediction at P3, declared here for the next-PC mux
  block_pred_t                                     final_pred;

  assign p1_high_inc = p1_pc_q[VaddrWidth-1:NearLsb] + 1'b1;

  always_comb begin
    p1_guess.len = BlockLenWidth'(BlockParcels);
    p1_guess.slots = '0;
    p1_guess.taken = 1'b0;
    p1_guess.taken_slot = 1'b0;
    p1_guess.target = near_add(p1_pc_q, p1_high_inc, parcel_bytes(BlockLenWidth'(BlockParcels)));
    if (ubtb_hit) begin
      p1_guess = ubtb_pred;
    end
    for (int s = 0; s < NumSlots; s++) begin
      p1_branch_pc[s] =
          near_add(p1_pc_q, p1_high_inc, parcel_bytes(BlockLenWidth'(p1_guess.slots[s].offset)));
    end
  end

  // P0 next-PC mux
  logic [VaddrWidth-1:0] next_pc;

  always_comb begin
    if (restart_valid_i) begin
      next_pc = restart_i.pc;
    end else if (p3_override) begin
      next_pc = final_pred.target;
    end else if (boot_q) begin
      next_pc = reset_pc_i;
    end else begin
      next_pc = p1_guess.target;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q         <= 1'b1;
      noncanonical_q <= 1'b0;
      p1_valid_q     <= 1'b0;
      p1_pc_q        <= '0;
    end else begin
      boot_q <= 1'b0;
      if (restart_valid_i) begin
        noncanonical_q <= restart_i.noncanonical;
      end
      if (restart_valid_i || p3_override || boot_q || p1_fire) begin
        p1_valid_q <= 1'b1;
        p1_pc_q    <= next_pc;
      end
    end
  end


  // P1 requests
  assign p1_reach = {1'b0, p1_pc_q[PageOffsetWidth-1:0]} + (PageOffsetWidth + 1)'(ItlbReachBytes);

  assign itlb_req_valid_o = p1_fire;
  assign itlb_req_o.start = p1_pc_q;
  assign itlb_req_o.crosses = p1_reach > (PageOffsetWidth + 1)'(PageBytes);
  assign itlb_req_o.noncanonical = noncanonical_q;

  assign tage_p1_valid_o = p1_valid_q && !grant;
  assign tage_p1_pc_o = p1_pc_q;
  assign tage_p1_fire_o = p1_fire;
  assign tage_p2_fire_o = p2_fire;
  assign tage_flush_o = flush;
  assign tage_spec_valid_o = p1_fire;
  assign tage_spec_o = block_hist(
      p1_guess.slots, p1_guess.taken, p1_guess.taken_slot, p1_branch_pc
  );

  // ---------------------------------------------------------------------------
  // P2: BTB compare, translation, enqueue
  // ---------------------------------------------------------------------------
  logic        [  VaddrWidth-1:0] p2_pc_q;
  block_pred_t                    p2_guess_q;
  logic                           p2_ubtb_hit_q;
  logic        [UbtbIdxWidth-1:0] p2_ubtb_idx_q;
  hist_ckpt_t                     p2_hist_q;
  logic                           p2_trans_ok_q;
  trans_t                         p2_trans_q;
  trans_t                         p2_trans;

  logic                           btb_hit;
  logic        [ BtbWayWidth-1:0] btb_way;
  btb_data_t                      btb_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q    <= 1'b0;
      p2_trans_ok_q <= 1'b0;
    end else begin
      if (flush) begin
        p2_valid_q <= 1'b0;
      end else if (p1_fire) begin
        p2_valid_q <= 1'b1;
      end else if (p2_fire) begin
        p2_valid_q <= 1'b0;
      end
      if (p1_fire) begin
        p2_trans_ok_q <= 1'b0;
      end else if (p2_valid_q && itlb_resp_valid_i) begin
        p2_trans_ok_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_fire) begin
      p2_pc_q       <= p1_pc_q;
      p2_guess_q    <= p1_guess;
      p2_ubtb_hit_q <= ubtb_hit;
      p2_ubtb_idx_q <= ubtb_idx;
      p2_hist_q     <= tage_ckpt_i;
    end
    if (p2_valid_q && !p2_trans_ok_q && itlb_resp_valid_i) begin
      p2_trans_q <= itlb_resp_i;
    end
  end

  assign trans_ready = p2_trans_ok_q || itlb_resp_valid_i;
  assign p2_trans    = p2_trans_ok_q ? p2_trans_q : itlb_resp_i;
  assign itlb_flush_o = flush && p2_valid_q && !trans_ready;

  cu_btb u_btb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rd_req_i        (p1_valid_q && !grant),
      .rd_fire_i       (p1_fire),
      .rd_set_i        (btb_set(p1_pc_q)),
      .cmp_tag_i       (btb_tag(p2_pc_q)),
      .hit_o           (btb_hit),
      .hit_way_o       (btb_way),
      .hit_data_o      (btb_data),
      .wr_valid_i      (btb_wr_valid),
      .wr_set_i        (btb_wr_set),
      .wr_way_i        (btb_wr_way),
      .wr_entry_valid_i(btb_wr_entry_valid),
      .wr_entry_i      (btb_wr_entry),
      .vld_set_i       (vld_set),
      .vld_o           (vld)
  );

  // indirect table, read with the path history before the P1 block
  logic                            ind_hit;
  logic       [   IndWayWidth-1:0] ind_way;
  logic                            ind_fall;
  logic       [IndTargetWidth-1:0] ind_target;
  ind_chk_t                        ind_chk;
  logic                            ind_chk_apply;
  logic                            ind_chk_write;
  logic       [   IndWayWidth-1:0] ind_chk_way;
  logic                            ind_wr_valid;
  logic       [   IndSetWidth-1:0] ind_wr_set;
  logic       [   IndWayWidth-1:0] ind_wr_way;
  ind_entry_t                      ind_wr_entry;

  if (INDIRECT_EN) begin : g_ind
    cu_ind u_ind (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rd_req_i    (p1_valid_q && !grant),
        .rd_fire_i   (p1_fire),
        .rd_set_i    (ind_set(p1_pc_q, tage_ckpt_i.path)),
        .cmp_tag_i   (ind_tag(p2_pc_q, p2_hist_q.path)),
        .hit_o       (ind_hit),
        .hit_way_o   (ind_way),
        .hit_fall_o  (ind_fall),
        .hit_target_o(ind_target),
        .chk_i       (ind_chk),
        .chk_apply_i (ind_chk_apply),
        .chk_write_o (ind_chk_write),
        .chk_way_o   (ind_chk_way),
        .wr_valid_i  (ind_wr_valid),
        .wr_set_i    (ind_wr_set),
        .wr_way_i    (ind_wr_way),
        .wr_entry_i  (ind_wr_entry)
    );
  end else begin : g_no_ind
    // Without the table indirect jumps take the BTB target.
    assign ind_hit       = 1'b0;
    assign ind_way       = '0;
    assign ind_fall      = 1'b0;
    assign ind_target    = '0;
    assign ind_chk_write = 1'b0;
    assign ind_chk_way   = '0;

    logic unused_ind;
    assign unused_ind = ^{ind_chk, ind_chk_apply, ind_wr_valid, ind_wr_set, ind_wr_way, ind_wr_entry};
  end

  // P2 stays while P3 may stall, and an override can then only come from a
  // P3 that moves, so neither term waits for the return stack's full flag to
  // meet the final prediction.
  assign ftq_enq_valid_o = p2_offer_valid_o && !restart_valid_i && !(p3_valid_q && differs);

  // The offer to the paths leaves out the restart and the override, which come
  // late. The translation is in, because the ITLB answers from its own flops.
  assign p2_offer_valid_o = p2_valid_q && trans_ready && !p3_block;
  assign ev_block_o = p2_fire;

  assign ftq_enq_o.start = p2_pc_q;
  assign ftq_enq_o.len = p2_guess_q.len;
  assign ftq_enq_o.slots = p2_guess_q.slots;
  assign ftq_enq_o.taken = p2_guess_q.taken;
  assign ftq_enq_o.taken_slot = p2_guess_q.taken_slot;
  assign ftq_enq_o.target = p2_guess_q.target;
  assign ftq_enq_o.trans = p2_trans;
  assign ftq_enq_o.hist = p2_hist_q;

  // addresses P3 needs, formed here from the BTB entry
  logic      [  NearHighWidth-1:0]                 p2_high_inc;
  logic      [TargetHighWidth-1:0]                 p2_target_high;
  logic      [TargetHighWidth-1:0]                 p2_target_high_inc;
  logic      [TargetHighWidth-1:0]                 p2_target_high_dec;
  btb_data_t                                       p2_btb;
  logic      [       NumSlots-1:0][VaddrWidth-1:0] p2_branch_pc;
  logic      [       NumSlots-1:0][VaddrWidth-1:0] p2_return_pc;
  logic      [       NumSlots-1:0][VaddrWidth-1:0] p2_slot_target;
  logic      [     VaddrWidth-1:0]                 p2_fall_pc;
  logic      [       NumSlots-1:0]                 p2_target_ok;
  logic      [       NumSlots-1:0]                 p2_ind_slot;
  ind_meta_t                                       p2_ind_meta;

  assign p2_high_inc        = p2_pc_q[VaddrWidth-1:NearLsb] + 1'b1;
  assign p2_target_high     = p2_pc_q[VaddrWidth-1:TargetHighLsb];
  assign p2_target_high_inc = p2_target_high + 1'b1;
  assign p2_target_high_dec = p2_target_high - 1'b1;
  assign p2_btb             = btb_hit ? btb_data : BtbDataEmpty;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      p2_branch_pc[s] =
          near_add(p2_pc_q, p2_high_inc, parcel_bytes(BlockLenWidth'(p2_btb.slots[s].offset)));
      p2_return_pc[s] = near_add(p2_pc_q, p2_high_inc, slot_end_bytes(slot_view(p2_btb.slots[s])));
      unique case (p2_btb.slots[s].carry)
        CarryInc: p2_slot_target[s][VaddrWidth-1:TargetHighLsb] = p2_target_high_inc;
        CarryDec: p2_slot_target[s][VaddrWidth-1:TargetHighLsb] = p2_target_high_dec;
        default:  p2_slot_target[s][VaddrWidth-1:TargetHighLsb] = p2_target_high;
      endcase
      p2_slot_target[s][TargetHighLsb-1:0] = {p2_btb.slots[s].target_low, 1'b0};
      p2_target_ok[s] = p2_btb.slots[s].carry != CarryNone;

      // an indirect slot takes the table's target on a hit, or falls through
      p2_ind_slot[s] = p2_btb.slots[s].valid && is_indirect(p2_btb.slots[s].br_type);
      if (ind_hit && p2_ind_slot[s]) begin
        p2_slot_target[s] = {ind_target, 1'b0};
        p2_target_ok[s]   = !ind_fall;
      end
    end
  end

  // a block can only push the return stack at a call slot
  logic p2_may_push;

  always_comb begin
    p2_may_push = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (p2_btb.slots[s].valid && (p2_btb.slots[s].br_type inside {BrCall, BrIndCall})) begin
        p2_may_push = 1'b1;
      end
    end
  end

  assign p2_ind_meta.hit = ind_hit && (|p2_ind_slot);
  assign p2_ind_meta.way = ind_way;

  assign p2_fall_pc = near_add(p2_pc_q, p2_high_inc, parcel_bytes(p2_btb.fall_len));

  // Which slot ends the block is known only at P3, from the direction. We
  // compare the block that each outcome would give with the guess here, so the
  // override at P3 is a select behind the direction, and only a return's
  // target from the return stack is compared there. Index s stands for slot s
  // taken, and index NumSlots for none.
  logic [NumSlots-1:0] p2_ret_slot;
  logic [  NumSlots:0] p2_differs;

  always_comb begin
    block_pred_t outcome;
    for (int s = 0; s < NumSlots; s++) begin
      outcome.len        = slot_end_len(p2_btb.slots[s].offset, p2_btb.slots[s].rvc);
      outcome.slots[0]   = slot_view(p2_btb.slots[0]);
      outcome.slots[1]   = (s == 0) ? '0 : slot_view(p2_btb.slots[1]);
      outcome.taken      = 1'b1;
      outcome.taken_slot = 1'(s);
      outcome.target     = p2_slot_target[s];
      p2_ret_slot[s]     = (p2_btb.slots[s].br_type == BrRet);
      if (p2_ret_slot[s]) begin
        outcome.target = p2_guess_q.target;
      end
      p2_differs[s] = (outcome != p2_guess_q);
    end

    outcome.len          = p2_btb.fall_len;
    outcome.slots[0]     = slot_view(p2_btb.slots[0]);
    outcome.slots[1]     = slot_view(p2_btb.slots[1]);
    outcome.taken        = 1'b0;
    outcome.taken_slot   = 1'b0;
    outcome.target       = p2_fall_pc;
    p2_differs[NumSlots] = (outcome != p2_guess_q);
  end

  // ---------------------------------------------------------------------------
  // P3: final prediction
  // ---------------------------------------------------------------------------
  logic        [  VaddrWidth-1:0]                 p3_pc_q;
  ftq_ptr_t                                       p3_ptr_q;
  block_pred_t                                    p3_guess_q;
  logic                                           p3_ubtb_hit_q;
  logic        [UbtbIdxWidth-1:0]                 p3_ubtb_idx_q;
  hist_ckpt_t                                     p3_hist_q;
  logic                                           p3_btb_hit_q;
  logic        [ BtbWayWidth-1:0]                 p3_btb_way_q;
  btb_data_t                                      p3_btb_q;
  logic        [    NumSlots-1:0][VaddrWidth-1:0] p3_branch_pc_q;
  logic        [    NumSlots-1:0][VaddrWidth-1:0] p3_return_pc_q;
  logic        [    NumSlots-1:0][VaddrWidth-1:0] p3_slot_target_q;
  logic        [  VaddrWidth-1:0]                 p3_fall_pc_q;
  logic        [    NumSlots-1:0]                 p3_target_ok_q;
  ind_meta_t                                      p3_ind_meta_q;
  logic                                           p3_may_push_q;
  logic        [    NumSlots-1:0]                 p3_ret_slot_q;
  logic        [      NumSlots:0]                 p3_differs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else if (p2_fire) begin
      p3_valid_q <= 1'b1;
    end else if (restart_valid_i || p3_done) begin
      p3_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_fire) begin
      p3_pc_q          <= p2_pc_q;
      p3_ptr_q         <= ftq_enq_ptr_i;
      p3_guess_q       <= p2_guess_q;
      p3_ubtb_hit_q    <= p2_ubtb_hit_q;
      p3_ubtb_idx_q    <= p2_ubtb_idx_q;
      p3_hist_q        <= p2_hist_q;
      p3_btb_hit_q     <= btb_hit;
      p3_btb_way_q     <= btb_way;
      p3_btb_q         <= p2_btb;
      p3_branch_pc_q   <= p2_branch_pc;
      p3_return_pc_q   <= p2_return_pc;
      p3_slot_target_q <= p2_slot_target;
      p3_fall_pc_q     <= p2_fall_pc;
      p3_target_ok_q   <= p2_target_ok;
      p3_ind_meta_q    <= p2_ind_meta;
      p3_may_push_q    <= p2_may_push;
      p3_ret_slot_q    <= p2_ret_slot;
      p3_differs_q     <= p2_differs;
    end
  end

  // walk the slots in offset order, the first taken one ends the block
  logic      [        NumSlots-1:0] slot_taken;
  logic                             final_slot;
  br_type_e                         taken_type;
  logic      [BlockOffsetWidth-1:0] taken_offset;
  logic                             taken_rvc;
  ras_op_e                          final_ras_op;
  hist_upd_t                        final_hist;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NumSlots-1:0] slots_taken(logic [NumSlots-1:0] dir, btb_data_t btb,
                                                      logic [NumSlots-1:0] target_ok);
    logic [NumSlots-1:0] taken;
    for (int s = 0; s < NumSlots; s++) begin
      unique case (btb.slots[s].br_type)
        BrCond:  taken[s] = dir[s] && (btb.slots[s].carry != CarryNone);
        BrRet:   taken[s] = 1'b1;
        BrNone:  taken[s] = 1'b0;
        default: taken[s] = target_ok[s];
      endcase
      taken[s] = taken[s] && btb.slots[s].valid;
    end
    return taken;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    slot_taken            = slots_taken(tage_p3_taken_i, p3_btb_q, p3_target_ok_q);

    final_slot            = !slot_taken[0];
    taken_type            = p3_btb_q.slots[final_slot].br_type;
    taken_offset          = p3_btb_q.slots[final_slot].offset;
    taken_rvc             = p3_btb_q.slots[final_slot].rvc;

    final_pred.taken      = |slot_taken;
    final_pred.taken_slot = final_pred.taken && final_slot;
    final_pred.slots[0]   = slot_view(p3_btb_q.slots[0]);
    final_pred.slots[1]   = slot_taken[0] ? '0 : slot_view(p3_btb_q.slots[1]);
    if (final_pred.taken) begin
      final_pred.len = slot_end_len(taken_offset, taken_rvc);
      final_pred.target = (taken_type == BrRet) ? ras_top_addr_i : p3_slot_target_q[final_slot];
    end else begin
      final_pred.len    = p3_btb_q.fall_len;
      final_pred.target = p3_fall_pc_q;
    end

    final_hist =
        block_hist(final_pred.slots, final_pred.taken, final_pred.taken_slot, p3_branch_pc_q);
  end

  // Override from the outcome compares of P2. The return stack compares its
  // next top with both guesses that P3 may hold after the edge, and p3_new_q
  // picks the answer for the block that P3 did take.
  logic p3_new_q;
  logic ret_target_differs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_new_q <= 1'b0;
    end else begin
      p3_new_q <= p2_fire;
    end
  end

  assign ras_cmp_new_addr_o  = p2_guess_q.target;
  assign ras_cmp_held_addr_o = p3_guess_q.target;
  assign ret_target_differs  = p3_new_q ? ras_differs_new_i : ras_differs_held_i;

  // The directions come late from TAGE. The override and the return-stack
  // operation are formed from P3's flops for every pair of directions, and
  // the directions only pick one at the end.
  localparam int unsigned NumDirs = 2 ** NumSlots;

  logic    [NumDirs-1:0] differs_by_dir;
  ras_op_e               ras_op_by_dir  [NumDirs];

  always_comb begin
    for (int d = 0; d < NumDirs; d++) begin
      logic [NumSlots-1:0] taken;
      logic                exit_slot;

      taken = slots_taken(NumSlots'(d), p3_btb_q, p3_target_ok_q);
      exit_slot = !taken[0];

      differs_by_dir[d] = p3_differs_q[NumSlots];
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (taken[s]) begin
          differs_by_dir[d] = p3_differs_q[s] || (p3_ret_slot_q[s] && ret_target_differs);
        end
      end

      ras_op_by_dir[d] = RasNop;
      if (|taken) begin
        unique case (p3_btb_q.slots[exit_slot].br_type)
          BrCall, BrIndCall: ras_op_by_dir[d] = RasPush;
          BrRet:             ras_op_by_dir[d] = RasPop;
          default:           ras_op_by_dir[d] = RasNop;
        endcase
      end
    end
  end

  assign differs = differs_by_dir[tage_p3_taken_i];
  assign final_ras_op = ras_op_by_dir[tage_p3_taken_i];

  // P3 waits while the return stack applies a restart, and a push also waits
  // for a free entry
  assign p3_stall = ras_hold_i || ((final_ras_op == RasPush) && ras_full_i);
  assign p3_override = p3_done && differs;

  // The stall as P2 sees it, from registers only. It holds P2 behind a block
  // with a call slot while the store is full, even when the call is not
  // taken, which costs that block one bubble.
  assign p3_block = p3_valid_q && (ras_hold_i || (p3_may_push_q && ras_full_i));

  // The return stack registers a restart and applies it a cycle later over
  // whatever P3 did, so P3's operation is not gated by the late restart.
  assign ras_p3_valid_o = p3_valid_q && !p3_stall && (final_ras_op != RasNop);
  assign ras_p3_op_o = final_ras_op;
  assign ras_p3_push_addr_o = p3_return_pc_q[final_slot];

  assign tage_repair_valid_o = p3_override;
  assign tage_repair_ckpt_o = p3_hist_q;
  assign tage_repair_upd_o = final_hist;

  assign ev_override_o = p3_override;

  // FTQ final record
  assign ftq_final_valid_o = p3_done;
  assign ftq_final_o.ptr = p3_ptr_q;
  assign ftq_final_o.override = differs;
  assign ftq_final_o.len = final_pred.len;
  assign ftq_final_o.slots = final_pred.slots;
  assign ftq_final_o.taken = final_pred.taken;
  assign ftq_final_o.taken_slot = final_pred.taken_slot;
  assign ftq_final_o.target = final_pred.target;
  assign ftq_final_o.meta.ubtb_hit = p3_ubtb_hit_q;
  assign ftq_final_o.meta.btb_hit = p3_btb_hit_q;
  assign ftq_final_o.meta.btb_way = p3_btb_way_q;
  assign ftq_final_o.meta.bim_ctr = tage_p3_ctr_i;
  assign ftq_final_o.meta.cond_pred = tage_p3_taken_i;
  assign ftq_final_o.meta.ind = p3_ind_meta_q;
  assign ftq_final_o.meta.tage = tage_p3_meta_i;
  assign ftq_final_o.ras = ras_ckpt_i;

  // micro-BTB training
  cu_ubtb u_ubtb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_pc_i   (p1_pc_q[VaddrWidth-1:1]),
      .hit_o         (ubtb_hit),
      .hit_idx_o     (ubtb_idx),
      .hit_pred_o    (ubtb_pred),
      .update_valid_i(p3_override),
      .update_hit_i  (p3_ubtb_hit_q),
      .update_idx_i  (p3_ubtb_idx_q),
      .update_pc_i   (p3_pc_q[VaddrWidth-1:1]),
      .update_keep_i (final_pred.slots[0].valid),
      .update_pred_i (final_pred)
  );

  // End choice, from P3's registers only
  assign p3_choice_valid_o = p3_valid_q;
  assign p3_choice_o.ptr = p3_ptr_q;
  assign p3_choice_o.fall_len = p3_btb_q.fall_len;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      p3_choice_o.slots[s] = slot_view(p3_btb_q.slots[s]);
    end
  end

  // trace
  assign trace_valid_o = p3_done;
  assign trace_o.ptr = p3_ptr_q;
  assign trace_o.start = p3_pc_q;
  assign trace_o.len = final_pred.len;
  assign trace_o.slots = final_pred.slots;
  assign trace_o.taken = final_pred.taken;
  assign trace_o.taken_slot = final_pred.taken_slot;
  assign trace_o.target = final_pred.target;
  assign trace_o.ghist_ptr = p3_hist_q.ptr;
  assign trace_o.ghist_recent = p3_hist_q.recent;
  assign trace_o.path = p3_hist_q.path;
  assign trace_o.ras_depth = ras_ckpt_i.depth;
  assign trace_o.ras_top = ras_ckpt_i.top_addr;

  // ---------------------------------------------------------------------------
  // Training
  // ---------------------------------------------------------------------------
  cu_pred_update #(
      .INDIRECT_EN(INDIRECT_EN)
  ) u_update (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .snap_valid_i        (p2_fire),
      .snap_idx_i          (ftq_enq_ptr_i.idx),
      .snap_data_i         (p2_btb),
      .train_valid_i       (train_valid_i),
      .train_i             (train_i),
      .train_ready_o       (train_ready_o),
      .tage_chk_o          (tage_chk_o),
      .tage_chk_load_o     (tage_chk_load_o),
      .tage_chk_change_i   (tage_chk_change_i),
      .tage_chk_meta_i     (tage_chk_meta_i),
      .tage_chk_push_o     (tage_chk_push_o),
      .p1_idle_i           (p1_idle),
      .p1_fresh_i          (p1_fresh_q),
      .grant_o             (grant),
      .btb_wr_valid_o      (btb_wr_valid),
      .btb_wr_set_o        (btb_wr_set),
      .btb_wr_way_o        (btb_wr_way),
      .btb_wr_entry_valid_o(btb_wr_entry_valid),
      .btb_wr_entry_o      (btb_wr_entry),
      .vld_set_o           (vld_set),
      .vld_i               (vld),
      .tage_wr_valid_o     (tage_wr_valid_o),
      .tage_wr_o           (tage_wr_o),
      .ind_chk_o           (ind_chk),
      .ind_chk_apply_o     (ind_chk_apply),
      .ind_chk_write_i     (ind_chk_write),
      .ind_chk_way_i       (ind_chk_way),
      .ind_wr_valid_o      (ind_wr_valid),
      .ind_wr_set_o        (ind_wr_set),
      .ind_wr_way_o        (ind_wr_way),
      .ind_wr_entry_o      (ind_wr_entry)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `CU_ASSERT_KNOWN(EnqValidKnown, ftq_enq_valid_o)
  `CU_ASSERT_KNOWN(FinalValidKnown, ftq_final_valid_o)
  `CU_ASSERT_KNOWN(ItlbReqKnown, itlb_req_valid_o)
  `CU_ASSERT_KNOWN(RestartKnown, restart_valid_i)
  `CU_ASSERT_KNOWN(FinalKnown, ftq_final_valid_o ? ftq_final_o : '0)
  `CU_ASSERT_KNOWN(EnqKnown, ftq_enq_valid_o ? ftq_enq_o : '0)
  `CU_ASSERT(EnqOnlyWhenFiring, ev_block_o == (ftq_enq_valid_o && ftq_enq_ready_i))
  `CU_ASSERT(EnqHolds, ftq_enq_valid_o && !ftq_enq_ready_i |=> flush || (ftq_enq_valid_o && $stable
                       (ftq_enq_o)))
  `CU_ASSERT(NoFireDuringWrite, grant |-> !p1_fire)
  `CU_ASSERT(NoPushWhenFull, ras_p3_valid_o && (ras_p3_op_o == RasPush) |-> !ras_full_i)
  `CU_ASSERT(OverrideKeepsStart, p3_override |-> trace_o.start == p3_pc_q)
  `CU_ASSERT(
      FinalLength,
      ftq_final_valid_o |-> (ftq_final_o.len != '0) && (ftq_final_o.len <= BlockLenWidth'(BlockParcels)))
  `CU_ASSERT(P3WaitsOnlyForRas,
             p3_valid_q && !p3_done && !restart_valid_i |-> ras_full_i || ras_hold_i)
  `CU_ASSERT(ItlbOneOutstanding, itlb_req_valid_o |-> !p2_valid_q || p2_fire)
  `CU_ASSERT(BlockCoversStall, p3_valid_q && p3_stall |-> p3_block)
  `CU_ASSERT(PushNeedsCallSlot, p3_valid_q && (final_ras_op == RasPush) |-> p3_may_push_q)
  `CU_ASSERT(EnqNotDuringFlush, ftq_enq_valid_o |-> !flush)
  `CU_ASSERT(EnqWithinOffer, ftq_enq_valid_o |-> p2_offer_valid_o)
  `CU_ASSERT_KNOWN(OfferValidKnown, p2_offer_valid_o)
  `CU_COVER(OfferWithoutEnq, p2_offer_valid_o && !ftq_enq_valid_o)
  `CU_ASSERT(RetDiffersExact,
             p3_valid_q |-> (ret_target_differs == (ras_top_addr_i != p3_guess_q.target)))
  `CU_ASSERT(
      RasOpMatchesFinal,
      p3_valid_q |-> (final_ras_op == (!final_pred.taken ? RasNop : (taken_type inside {BrCall, BrIndCall}) ? RasPush : (taken_type == BrRet) ? RasPop : RasNop)))
  `CU_ASSERT(DiffersMatchesFinal, p3_valid_q |-> differs == (final_pred != p3_guess_q))
  `CU_COVER(OverrideSeen, p3_override)
  `CU_COVER(UbtbChain, p1_fire && ubtb_hit && p1_guess.taken)
  `CU_COVER(ItlbWait, p2_valid_q && !trans_ready)
  `CU_COVER(RasStall, p3_valid_q && p3_stall)
  `CU_COVER(RasBlockWithoutStall, p2_valid_q && p3_block && !p3_stall)
  `CU_COVER(RestartOverOverride, restart_valid_i && p3_valid_q && differs)

endmodule
