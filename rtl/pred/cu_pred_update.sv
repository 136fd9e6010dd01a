`include "cu_assert.svh"

// Training: each committed block is registered twice, checked against the
// direction predictor as it moves from the first stage to the second, and
// turned into a new BTB entry in the second. Records that change any array
// wait in an eight-entry buffer until a write slot is granted. We keep the BTB
// data each block read at prediction in a table beside the FTQ, and written
// records stay in the buffer after their write, so a block trained shortly
// after another with the same start builds on that update instead of on a
// stale read.
module cu_pred_update
  import cu_pkg::*;
  import cu_pred_pkg::*;
#(
    parameter bit INDIRECT_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // BTB data read by each enqueued block
    input logic                        snap_valid_i,
    input logic      [FtqIdxWidth-1:0] snap_idx_i,
    input btb_data_t                   snap_data_i,

    // committed blocks from the FTQ
    input  logic   train_valid_i,
    input  train_t train_i,
    output logic   train_ready_o,

    // direction predictor check, and the metadata the record is trained from
    output train_t     tage_chk_o,
    output logic       tage_chk_load_o,
    input  logic       tage_chk_change_i,
    input  pred_meta_t tage_chk_meta_i,
    output logic       tage_chk_push_o,

    // write slot
    input  logic p1_idle_i,
    input  logic p1_fresh_i,
    output logic grant_o,

    output logic                         btb_wr_valid_o,
    output logic       [BtbSetWidth-1:0] btb_wr_set_o,
    output logic       [BtbWayWidth-1:0] btb_wr_way_o,
    output logic                         btb_wr_entry_valid_o,
    output btb_entry_t                   btb_wr_entry_o,

    output logic [BtbSetWidth-1:0] vld_set_o,
    input  logic [    BtbWays-1:0] vld_i,

    output logic   tage_wr_valid_o,
    output train_t tage_wr_o,

    // indirect table: counter check of the block in training, and target write
    output ind_chk_t                     ind_chk_o,
    output logic                         ind_chk_apply_o,
    input  logic                         ind_chk_write_i,
    input  logic       [IndWayWidth-1:0] ind_chk_way_i,
    output logic                         ind_wr_valid_o,
    output logic       [IndSetWidth-1:0] ind_wr_set_o,
    output logic       [IndWayWidth-1:0] ind_wr_way_o,
    output ind_entry_t                   ind_wr_entry_o
);

  // ---------------------------------------------------------------------------
  // BTB data per FTQ entry
  // ---------------------------------------------------------------------------
  btb_data_t [FtqDepth-1:0] snap_q;

  always_ff @(posedge clk_i) begin
    if (snap_valid_i) begin
      snap_q[snap_idx_i] <= snap_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Training stages
  // ---------------------------------------------------------------------------
  // T0 only registers the block, so that the direction predictor can check it
  // from a register and hand its answer to T1 from another. T1 does the rest.
  logic      t0_valid_q;
  train_t    t0_q;
  btb_data_t t0_snap_q;
  logic      t0_leave;
  logic      t1_valid_q;
  train_t    t1_q;
  btb_data_t t1_snap_q;
  logic      t1_leave;
  logic      t1_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t0_valid_q <= 1'b0;
      t1_valid_q <= 1'b0;
    end else begin
      if (train_ready_o) begin
        t0_valid_q <= train_valid_i;
      end
      if (!t1_valid_q || t1_leave) begin
        t1_valid_q <= t0_valid_q;
      end
    end
  end

  // The snapshot is taken with the record, because the FTQ entry can be reused
  // while the record waits in T0.
  always_ff @(posedge clk_i) begin
    if (train_valid_i && train_ready_o) begin
      t0_q      <= train_i;
      t0_snap_q <= snap_q[train_i.ptr.idx];
    end
    if (tage_chk_load_o) begin
      t1_q      <= t0_q;
      t1_snap_q <= t0_snap_q;
    end
  end

  assign t0_leave        = !t1_valid_q || t1_leave;
  assign train_ready_o   = !t0_valid_q || t0_leave;
  assign tage_chk_o      = t0_q;
  assign tage_chk_load_o = t0_valid_q && t0_leave;

  // Training needs neither the translation nor the return-stack checkpoint.
  /* verilator lint_off UNUSEDSIGNAL */
  ftq_entry_t                   entry;
  /* verilator lint_on UNUSEDSIGNAL */
  resolve_t                     resolve;
  logic       [BtbSetWidth-1:0] t1_set;
  logic       [BtbTagWidth-1:0] t1_tag;

  assign entry     = t1_q.entry;
  assign resolve   = entry.resolve;
  assign t1_set    = btb_set(entry.start);
  assign t1_tag    = btb_tag(entry.start);
  assign vld_set_o = t1_set;

  // ---------------------------------------------------------------------------
  // Update buffer
  // ---------------------------------------------------------------------------
  // Entries between head and tail wait for a write; the others hold records
  // already written, kept only as the base for later training.
  btb_upd_t  [   UpdEntries-1:0] btb_buf_q;
  tage_upd_t [   UpdEntries-1:0] tage_buf_q;
  ind_upd_t  [   UpdEntries-1:0] ind_buf_q;
  logic      [   UpdEntries-1:0] filled_q;
  logic      [  UpdIdxWidth-1:0] head_q;
  logic      [  UpdIdxWidth-1:0] tail_q;
  logic      [UpdCountWidth-1:0] count_q;
  logic                          buf_full;
  logic                          buf_empty;

  assign buf_full  = (count_q == UpdCountWidth'(UpdEntries));
  assign buf_empty = (count_q == '0);

  // youngest buffered record for the same block start
  logic                   fwd_hit;
  logic [UpdIdxWidth-1:0] fwd_idx;

  always_comb begin
    logic [UpdIdxWidth-1:0] idx;
    fwd_hit = 1'b0;
    fwd_idx = '0;
    for (int age = UpdEntries; age >= 1; age--) begin
      idx = tail_q - UpdIdxWidth'(age);
      if (filled_q[idx] && btb_buf_q[idx].we && (btb_buf_q[idx].set == t1_set) &&
          (btb_buf_q[idx].entry.tag == t1_tag)) begin
        fwd_hit = 1'b1;
        fwd_idx = idx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // New BTB entry
  // ---------------------------------------------------------------------------
  logic                        base_valid;
  btb_data_t                   base;
  logic      [BtbWayWidth-1:0] way;
  logic      [BtbWayWidth-1:0] victim_q;
  logic                        free_found;
  logic      [BtbWayWidth-1:0] free_way;

  // ways of this set that waiting records are about to fill
  logic      [    BtbWays-1:0] claimed;

  always_comb begin
    logic [UpdIdxWidth-1:0] idx;
    claimed = '0;
    for (int age = 0; age < UpdEntries; age++) begin
      idx = head_q + UpdIdxWidth'(age);
      if ((UpdCountWidth'(age) < count_q) && btb_buf_q[idx].we && btb_buf_q[idx].valid &&
          (btb_buf_q[idx].set == t1_set)) begin
        claimed[btb_buf_q[idx].way] = 1'b1;
      end
    end
  end

  // victim: a free way nobody claimed, else round robin past the claimed ones
  always_comb begin
    logic [BtbWayWidth-1:0] way_rr;
    free_found = 1'b0;
    free_way   = victim_q;
    for (int w = BtbWays - 1; w >= 0; w--) begin
      way_rr = victim_q + BtbWayWidth'(w);
      if (!claimed[way_rr]) begin
        free_way = way_rr;
      end
    end
    for (int w = BtbWays - 1; w >= 0; w--) begin
      if (!vld_i[w] && !claimed[w]) begin
        free_found = 1'b1;
        free_way   = BtbWayWidth'(w);
      end
    end
  end

  always_comb begin
    if (fwd_hit) begin
      base_valid = btb_buf_q[fwd_idx].valid;
      base       = btb_buf_q[fwd_idx].entry.data;
      way        = btb_buf_q[fwd_idx].way;
    end else if (entry.meta.btb_hit) begin
      base_valid = 1'b1;
      base       = t1_snap_q;
      way        = entry.meta.btb_way;
    end else begin
      base_valid = 1'b0;
      base       = BtbDataEmpty;
      way        = free_way;
    end
    // A start cleared by a buffered record holds no way any more, and the way
    // it held may already be promised to another start.
    if (!base_valid) begin
      base = BtbDataEmpty;
      way  = free_way;
    end
  end

  // slot of the resolved control transfer
  btb_slot_t resolved;
  logic      resolved_branch;
  logic      resolved_none;

  always_comb begin
    resolved.valid      = 1'b1;
    resolved.offset     = resolve.offset;
    resolved.br_type    = resolve.br_type;
    resolved.rvc        = resolve.rvc;
    resolved.target_low = resolve.target[1+:BtbTargetLowWidth];
    resolved.carry      = resolve.taken ? target_carry(entry.start, resolve.target) : CarryNone;
    if (resolve.br_type == BrRet) begin
      resolved.target_low = '0;
      resolved.carry      = CarrySame;
    end
    resolved_branch = resolve.valid && (resolve.br_type != BrNone);
    resolved_none   = resolve.valid && (resolve.br_type == BrNone);
  end

  btb_slot_t [NumSlots-1:0] kept;
  btb_slot_t [NumSlots-1:0] merged;
  btb_data_t                next;
  logic                     next_valid;
  logic                     btb_change;

  always_comb begin
    btb_slot_t [NumSlots-1:0] live;
    logic                     matched;

    // drop slots found to hold no branch
    live = base.slots;
    for (int s = 0; s < NumSlots; s++) begin
      for (int f = 0; f < NumSlots; f++) begin
        if (resolve.false_slot[f] && entry.slots[f].valid &&
            (entry.slots[f].offset == live[s].offset)) begin
          live[s].valid = 1'b0;
        end
      end
      if (resolved_none && (resolve.offset == live[s].offset)) begin
        live[s].valid = 1'b0;
      end
    end

    // compact
    kept = live;
    if (!live[0].valid) begin
      kept[0] = live[1];
      kept[1] = '0;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (!kept[s].valid) begin
        kept[s] = '0;
      end
    end

    // fix or add the resolved slot, in offset order
    merged  = kept;
    matched = 1'b0;
    if (resolved_branch) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (kept[s].valid && (kept[s].offset == resolve.offset)) begin
          matched   = 1'b1;
          merged[s] = resolved;
          if (!resolve.taken) begin
            merged[s].target_low = kept[s].target_low;
            merged[s].carry      = kept[s].carry;
          end
        end
      end
      if (!matched) begin
        if (!kept[0].valid) begin
          merged[0] = resolved;
        end else if (resolve.offset < kept[0].offset) begin
          merged[0] = resolved;
          merged[1] = kept[0];
        end else if (!kept[1].valid || (resolve.offset < kept[1].offset)) begin
          merged[1] = resolved;
        end
      end
    end

    next.slots = merged;
    next.fall_len = merged[1].valid ? slot_end_len(merged[1].offset, merged[1].rvc) :
        BlockLenWidth'(BlockParcels);
    next_valid = merged[0].valid;
    btb_change = (next_valid != base_valid) || (next_valid && (next != base));
  end

  // ---------------------------------------------------------------------------
  // Indirect exit
  // ---------------------------------------------------------------------------
  // A redirect at an indirect jump means its target was wrong. Without one,
  // the predicted exit was right. A jump to the instruction after it comes
  // back from the back end as not taken and is kept as a fall-through.
  logic                      ind_exit;
  logic                      ind_exit_fall;
  logic [IndTargetWidth-1:0] ind_exit_target;
  logic [   IndSetWidth-1:0] ind_exit_set;
  logic                      ind_write;

  always_comb begin
    br_type_e exit_type;
    exit_type = entry.slots[entry.taken_slot].valid ? entry.slots[entry.taken_slot].br_type : BrNone;
    ind_exit_fall = 1'b0;
    if (resolve.valid) begin
      ind_exit        = is_indirect(resolve.br_type);
      ind_exit_fall   = !resolve.taken;
      ind_exit_target = resolve.target[1+:IndTargetWidth];
    end else begin
      ind_exit        = entry.taken && is_indirect(exit_type);
      ind_exit_target = entry.target[1+:IndTargetWidth];
    end
  end

  assign ind_exit_set = ind_set(entry.start, entry.hist.path);

  always_comb begin
    logic [UpdIdxWidth-1:0] idx;
    ind_chk_o.valid   = INDIRECT_EN && t1_valid_q && ind_exit;
    ind_chk_o.set     = ind_exit_set;
    ind_chk_o.hit     = entry.meta.ind.hit;
    ind_chk_o.way     = entry.meta.ind.way;
    ind_chk_o.correct = !resolve.valid;
    ind_chk_o.claimed = '0;
    for (int age = 0; age < UpdEntries; age++) begin
      idx = head_q + UpdIdxWidth'(age);
      if ((UpdCountWidth'(age) < count_q) && ind_buf_q[idx].we &&
          (ind_buf_q[idx].set == ind_exit_set)) begin
        ind_chk_o.claimed[ind_buf_q[idx].way] = 1'b1;
      end
    end
  end

  assign ind_write       = ind_chk_o.valid && ind_chk_write_i;
  assign ind_chk_apply_o = t1_valid_q && t1_leave;

  // ---------------------------------------------------------------------------
  // Buffer write and read
  // ---------------------------------------------------------------------------
  btb_upd_t  push_btb;
  tage_upd_t push_tage;
  ind_upd_t  push_ind;
  logic      pop;

  always_comb begin
    push_btb.we           = btb_change;
    push_btb.valid        = next_valid;
    push_btb.set          = t1_set;
    push_btb.way          = way;
    push_btb.entry.tag    = t1_tag;
    push_btb.entry.data   = next;

    push_tage.we          = tage_chk_change_i;
    push_tage.ptr         = t1_q.ptr;
    push_tage.start       = entry.start;
    push_tage.len         = entry.len;
    push_tage.slots       = entry.slots;
    push_tage.taken       = entry.taken;
    push_tage.taken_slot  = entry.taken_slot;
    push_tage.target      = entry.target;
    push_tage.hist        = entry.hist;
    push_tage.meta        = tage_chk_meta_i;
    push_tage.resolve     = entry.resolve;

    push_ind.we           = ind_write;
    push_ind.set          = ind_exit_set;
    push_ind.way          = ind_chk_way_i;
    push_ind.entry.tag    = ind_tag(entry.start, entry.hist.path);
    push_ind.entry.fall   = ind_exit_fall;
    push_ind.entry.target = ind_exit_target;
  end

  // The stage waits while the buffer is full even when its record would change
  // nothing, so that the ready comes from flops. The FTQ walks training and
  // the return stack's commit off that ready in the same cycle.
  assign t1_leave = !buf_full;
  assign t1_push = t1_valid_q && (btb_change || tage_chk_change_i || ind_write) && !buf_full;

  // cu_tage keeps a record in its ring only when its own counters change, and
  // then the record is pushed whenever it leaves, so it is told of the leave
  // alone, which comes from flops.
  assign tage_chk_push_o = t1_valid_q && t1_leave;

  // A record also steals a cycle once it has waited too long, because a
  // record that later blocks build on is never pushed again and could
  // otherwise wait for good. We never steal the cycle of the first block
  // after a restart or an override, because that block sets the redirect
  // latency, and the restart cycle before it has already granted a write.
  logic [UpdWaitWidth-1:0] wait_q;
  logic                    starved;
  logic                    steal;

  assign starved = (wait_q == UpdWaitWidth'(UpdWaitMax));
  assign steal   = !p1_fresh_i && (starved || (count_q > UpdCountWidth'(UpdStealAbove)));
  assign grant_o = !buf_empty && (p1_idle_i || steal);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (buf_empty || grant_o) begin
      wait_q <= '0;
    end else if (!starved) begin
      wait_q <= wait_q + 1'b1;
    end
  end
  assign pop = grant_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      filled_q <= '0;
      victim_q <= '0;
    end else begin
      if (t1_push) begin
        tail_q           <= tail_q + 1'b1;
        filled_q[tail_q] <= 1'b1;
        if (btb_change && !base_valid && !free_found) begin
          victim_q <= free_way + 1'b1;
        end
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + UpdCountWidth'(t1_push) - UpdCountWidth'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_push) begin
      btb_buf_q[tail_q]  <= push_btb;
      tage_buf_q[tail_q] <= push_tage;
      ind_buf_q[tail_q]  <= push_ind;
    end
  end

  // The direction half of the head record crosses into cu_tage, where it
  // fans out to every table, so we keep a registered copy of it instead of
  // selecting it from the buffer in the write cycle.
  logic      [UpdIdxWidth-1:0] next_head;
  tage_upd_t                   tage_head_d;
  tage_upd_t                   tage_head_q;

  assign next_head = pop ? head_q + 1'b1 : head_q;

  always_comb begin
    tage_head_d = tage_head_q;
    if (t1_push && (tail_q == next_head)) begin
      tage_head_d = push_tage;
    end else if (pop) begin
      tage_head_d = tage_buf_q[head_q+1'b1];
    end
  end

  always_ff @(posedge clk_i) begin
    tage_head_q <= tage_head_d;
  end

  btb_upd_t  head_btb;
  tage_upd_t head_tage;
  ind_upd_t  head_ind;

  assign head_btb             = btb_buf_q[head_q];
  assign head_tage            = tage_head_q;
  assign head_ind             = ind_buf_q[head_q];

  assign btb_wr_valid_o       = grant_o && head_btb.we;
  assign btb_wr_set_o         = head_btb.set;
  assign btb_wr_way_o         = head_btb.way;
  assign btb_wr_entry_valid_o = head_btb.valid;
  assign btb_wr_entry_o       = head_btb.entry;

  always_comb begin
    tage_wr_o                  = '0;
    tage_wr_o.ptr              = head_tage.ptr;
    tage_wr_o.entry.start      = head_tage.start;
    tage_wr_o.entry.len        = head_tage.len;
    tage_wr_o.entry.slots      = head_tage.slots;
    tage_wr_o.entry.taken      = head_tage.taken;
    tage_wr_o.entry.taken_slot = head_tage.taken_slot;
    tage_wr_o.entry.target     = head_tage.target;
    tage_wr_o.entry.hist       = head_tage.hist;
    tage_wr_o.entry.meta       = head_tage.meta;
    tage_wr_o.entry.resolve    = head_tage.resolve;
  end

  assign tage_wr_valid_o = grant_o && head_tage.we;

  assign ind_wr_valid_o  = grant_o && head_ind.we;
  assign ind_wr_set_o    = head_ind.set;
  assign ind_wr_way_o    = head_ind.way;
  assign ind_wr_entry_o  = head_ind.entry;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `CU_ASSERT_STABLE_HS(TrainStable, train_valid_i, train_ready_o, train_i)
  `CU_ASSERT_KNOWN(TrainReadyKnown, train_ready_o)
  `CU_ASSERT(TrainWaitsOnlyWhenFull, (t1_valid_q && !train_ready_o) |-> buf_full)
  `CU_ASSERT(UpdCountRange, count_q <= UpdCountWidth'(UpdEntries))
  `CU_ASSERT(UpdNoPushWhenFull, buf_full |-> !t1_push)
  `CU_ASSERT(UpdTageChangePushed, tage_chk_push_o && tage_chk_change_i |-> t1_push)
  `CU_ASSERT(UpdGrantHasWork, grant_o |-> (head_btb.we || head_tage.we || head_ind.we))
  `CU_ASSERT(UpdNoIndWithoutTable, !INDIRECT_EN |-> !t1_push || !push_ind.we)
  `CU_ASSERT(UpdPointers, UpdIdxWidth'(tail_q - head_q) == UpdIdxWidth'(count_q))
  // the direction predictor only brings the counters up to date
  `CU_ASSERT(UpdTageSameProvider,
             t1_valid_q |-> (tage_chk_meta_i.tage.provider == entry.meta.tage.provider))
  `CU_ASSERT(UpdNoStealFresh, grant_o && p1_fresh_i |-> p1_idle_i)
  `CU_ASSERT(UpdTageHeadCopy, !buf_empty |-> (tage_head_q == tage_buf_q[head_q]))
  `CU_ASSERT(UpdLoadWhenFree, tage_chk_load_o |-> !t1_valid_q || tage_chk_push_o)
  `CU_ASSERT(UpdPushOnlyFromT1, tage_chk_push_o |-> t1_valid_q)
  `CU_COVER(UpdSteal, grant_o && !p1_idle_i)
  `CU_COVER(UpdStarved, grant_o && starved && !p1_idle_i)
  `CU_COVER(UpdFull, buf_full && t1_valid_q)
  `CU_COVER(UpdHeadFromPush, t1_push && (tail_q == next_head) && pop)
  `CU_COVER(UpdBothStagesWait, t0_valid_q && t1_valid_q && !t1_leave)
  `CU_COVER(UpdFullWaitsUnchanged,
            buf_full && t1_valid_q && !(btb_change || tage_chk_change_i || ind_write))
  `CU_COVER(UpdForward, t1_push && fwd_hit)
  `CU_COVER(UpdIndWrite, ind_wr_valid_o)
  `CU_COVER(UpdIndWithBtb, ind_wr_valid_o && btb_wr_valid_o)

endmodule
