`include "cu_assert.svh"

// Read stages of the fast path. F1 takes the hit lines from the data arrays, lines up
// the block's micro-ops in lanes and rebuilds its parcels, and confirms a provisional
// block once its final record arrives in a later cycle. F2 runs the same prediction
// check as predecode on the rebuilt parcels, then allocates the block's placeholders
// and writes its micro-ops in one go, in FTQ order with the slow path.
module cu_uc_read
  import cu_pkg::*;
  import cu_uc_pkg::*;
#(
    localparam int unsigned ParcelBits = ParcelBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // offered block and its lookup result, and its dispatch
    input logic steer_valid_i,
    input logic fire_i,
    input fetch_block_t block_i,
    input logic entry_i,
    input logic [1:0][UcMaxWindowLines-1:0] slot_valid_i,
    input logic [1:0][UcMaxWindowLines-1:0][UcWayWidth-1:0] slot_way_i,
    input logic [1:0][UcMaxWindowLines-1:0][UcLineCntWidth-1:0] slot_count_i,
    input logic [1:0][UcMaxWindowLines-1:0][UcLaneWidth-1:0] slot_base_i,
    input logic [UcSpanParcels:0] cover_i,
    input logic [UcSpanParcels-1:0] starts_i,
    input logic first_straddles_i,
    input logic second_starts_zero_i,
    output logic ready_o,
    output logic hold_o,
    output logic cancel_valid_o,
    output ftq_ptr_t cancel_ptr_o,

    input uc_line_t [UcBanks-1:0][UcWays-1:0] bank_data_i,

    input logic       final_valid_i,
    input ftq_final_t final_i,
    input squash_t    squash_i,

    output logic                           alloc_valid_o,
    input  logic                           alloc_ready_i,
    output uopq_alloc_t                    alloc_o,
    output uop_t        [MaxBlockUops-1:0] alloc_uops_o,

    output logic                  end_valid_o,
    output logic [VaddrWidth-1:0] end_pc_o,
    output logic                  end_straddle_o,

    output logic            early_valid_o,
    output early_redirect_t early_o,

    output logic ev_block_o
);

  localparam int unsigned Lanes = MaxBlockUops;
  localparam int unsigned LowWidth = LineOffsetWidth;


  // The stored micro-op of a compressed instruction holds its expansion, not the
  // fetched parcel. For the prediction check we only need the parcel's size, its
  // control-transfer type and target, so we encode a compressed instruction with
  // exactly those (c.j, c.jr, c.jalr, c.beqz, c.bnez) and a c.nop for the rest.
  // An illegal compressed instruction keeps its own parcel. The function reads
  // only the fields that decide those, so the rest stays unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ParcelBits-1:0] rvc_parcel(uc_uop_t uop);
    logic [ParcelBits-1:0] parcel;
    logic [          31:0] imm;
    imm    = uop.imm;
    parcel = 16'h0001;
    unique case (uop.uclass)
      UcJal: begin
        parcel = {
          3'b101, imm[11], imm[4], imm[9:8], imm[10], imm[6], imm[7], imm[3:1], imm[5], 2'b01
        };
      end
      UcJalr: begin
        parcel = {3'b100, (uop.rd.idx != 5'd0), uop.rs1.idx, 5'd0, 2'b10};
      end
      UcBranch: begin
        parcel = {
          2'b11, (uop.fn == FnBne), imm[8], imm[4:3], 3'd0, imm[7:6], imm[2:1], imm[5], 2'b01
        };
      end
      UcIllegal: begin
        parcel = uop.insn[ParcelBits-1:0];
      end
      default: begin
        parcel = 16'h0001;
      end
    endcase
    return parcel;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // F1 register
  // ---------------------------------------------------------------------------
  logic f1_valid_q;
  fetch_block_t f1_block_q;
  logic f1_entry_q;
  logic [1:0][UcMaxWindowLines-1:0] f1_slot_valid_q;
  logic [1:0][UcMaxWindowLines-1:0][UcWayWidth-1:0] f1_slot_way_q;
  logic [1:0][UcMaxWindowLines-1:0][UcLineCntWidth-1:0] f1_slot_count_q;
  logic [1:0][UcMaxWindowLines-1:0][UcLaneWidth-1:0] f1_slot_base_q;
  logic [UcSpanParcels:0] f1_cover_q;
  logic [UcSpanParcels-1:0] f1_starts_q;
  logic f1_first_straddles_q;
  logic f1_second_starts_zero_q;

  logic f1_final_now;
  fetch_block_t f1_block;
  logic f1_covered;
  logic f1_drop;
  logic f1_move;
  logic f1_leaves;
  logic f1_load;
  logic bounce;

  logic f2_valid_q;
  logic skid_valid_q;

  assign f1_final_now = f1_valid_q && final_valid_i && (final_i.ptr == f1_block_q.ptr);
  assign f1_block = f1_final_now ? block_final(f1_block_q, final_i) : f1_block_q;
  assign f1_covered = uc_covers(
      f1_cover_q,
      f1_starts_q,
      f1_first_straddles_q,
      f1_second_starts_zero_q,
      f1_block_q.start[UcIndexLow-1:1],
      f1_entry_q,
      f1_block.len
  );
  assign f1_drop = squash_i.valid && (squash_i.all || ftq_younger(
      f1_block_q.ptr, squash_i.keep_ptr
  ));

  // A provisional block, which the slow path holds too, waits here for its final
  // range. When the range is covered the slow path drops its copy, otherwise we
  // drop ours (a bounce).
  assign bounce = f1_valid_q && f1_block_q.provisional && f1_final_now && !f1_covered && !f1_drop;
  assign cancel_valid_o = f1_valid_q && f1_block_q.provisional && f1_final_now && f1_covered &&
      !f1_drop;
  assign cancel_ptr_o = f1_block_q.ptr;
  assign f1_move = f1_valid_q && !f1_drop && !bounce && !f1_block.provisional && !skid_valid_q;

  // F1 is free next cycle when its block has a final range and the skid entry
  // behind it is empty, or when the final record bounces it. F1 moves into F2
  // when F2 empties this cycle and into the skid entry otherwise, so the ready
  // never reads the queue's ready. It leaves out the coverage and the squash
  // too, and it is low in a few cycles where F1 would empty anyway (a bounce
  // with the skid entry full), which only costs the offered block a cycle.
  assign f1_leaves = (!f1_block_q.provisional || f1_final_now) && !skid_valid_q;
  assign ready_o = !f1_valid_q || f1_leaves;
  assign hold_o = !ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else if (fire_i) begin
      f1_valid_q <= 1'b1;
    end else if (f1_move || f1_drop || bounce) begin
      f1_valid_q <= 1'b0;
    end
  end

  // The data registers take the offered block whenever F1 can take one, so that
  // only f1_valid_q waits for the steer handshake.
  assign f1_load = steer_valid_i && ready_o;

  always_ff @(posedge clk_i) begin
    if (f1_load) begin
      f1_block_q              <= block_i;
      f1_entry_q              <= entry_i;
      f1_slot_valid_q         <= slot_valid_i;
      f1_slot_way_q           <= slot_way_i;
      f1_slot_count_q         <= slot_count_i;
      f1_slot_base_q          <= slot_base_i;
      f1_cover_q              <= cover_i;
      f1_starts_q             <= starts_i;
      f1_first_straddles_q    <= first_straddles_i;
      f1_second_starts_zero_q <= second_starts_zero_i;
    end else if (f1_final_now) begin
      f1_block_q <= f1_block;
    end
  end

  // ---------------------------------------------------------------------------
  // F1 lanes and parcels
  // ---------------------------------------------------------------------------
  uc_line_t [           1:0][UcMaxWindowLines-1:0] lines;
  logic     [     Lanes-1:0]                       lane_valid;
  uc_uop_t  [     Lanes-1:0]                       lane_uop;
  logic     [     Lanes-1:0][      UcPosWidth-1:0] lane_pos;
  logic     [BlockParcels:0][      ParcelBits-1:0] parcels;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < UcMaxWindowLines; j++) begin
        lines[i][j] = bank_data_i[f1_block_q.start[UcIndexLow]^1'(i)][f1_slot_way_q[i][j]];
      end
    end
  end

  always_comb begin
    for (int n = 0; n < Lanes; n++) begin
      lane_valid[n] = 1'b0;
      lane_uop[n]   = '0;
      lane_pos[n]   = '0;
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < UcMaxWindowLines; j++) begin
          logic [UcLaneWidth-1:0] k;
          k = UcLaneWidth'(n) - f1_slot_base_q[i][j];
          if (f1_slot_valid_q[i][j] && !k[UcLaneWidth-1] &&
              (k < UcLaneWidth'(f1_slot_count_q[i][j]))) begin
            lane_valid[n] = 1'b1;
            lane_uop[n]   = lane_uop[n] | lines[i][j][k[UcSlotWidth-1:0]];
            lane_pos[n]   = lane_pos[n] | {1'(i), lines[i][j][k[UcSlotWidth-1:0]].parcel};
          end
        end
      end
    end
  end

  // Block parcel q is the low half of the instruction that starts there, or the
  // high half of a full-size one that starts just before it.
  //
  // Span parcel 16 is the one parcel two hit lines can share, when a line of the
  // first window straddles into it and a line of the second window starts there.
  // We take the straddle's high half alone. No covered block uses the other line,
  // and its parcel may not match the straddle's bytes (a compressed instruction
  // is stored expanded), so merging it could change a jal target or a crack.
  always_comb begin
    for (int q = 0; q <= BlockParcels; q++) begin
      logic [UcPosWidth:0] at;
      logic                straddled;
      at = (UcPosWidth + 1)'(f1_block_q.start[UcIndexLow-1:1]) + (UcPosWidth + 1)'(q);
      straddled = f1_first_straddles_q && (at == (UcPosWidth + 1)'(UcWindowParcels));
      parcels[q] = '0;
      for (int n = 0; n < Lanes; n++) begin
        if (lane_valid[n] && !lane_uop[n].crack_idx) begin
          if (!straddled && ((UcPosWidth + 1)'(lane_pos[n]) == at)) begin
            parcels[q] = parcels[q] |
                (lane_uop[n].rvc ? rvc_parcel(lane_uop[n]) : lane_uop[n].insn[15:0]);
          end
          if (!lane_uop[n].rvc && ((UcPosWidth + 1)'(lane_pos[n]) + 1'b1 == at)) begin
            parcels[q] = parcels[q] | lane_uop[n].insn[31:16];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Skid entry and F2 register
  // ---------------------------------------------------------------------------
  typedef struct packed {
    fetch_block_t                          block;
    logic                                  entry;
    logic [Lanes-1:0]                      lane_valid;
    uc_uop_t [Lanes-1:0]                   lane_uop;
    logic [Lanes-1:0][UcPosWidth-1:0]      lane_pos;
    logic [BlockParcels:0][ParcelBits-1:0] parcels;
  } f2_stage_t;

  f2_stage_t                                     f1_out;
  f2_stage_t                                     skid_q;
  f2_stage_t                                     f2_in;
  fetch_block_t                                  f2_block_q;
  logic                                          f2_entry_q;
  logic         [     Lanes-1:0]                 f2_lane_valid_q;
  uc_uop_t      [     Lanes-1:0]                 f2_lane_uop_q;
  logic         [     Lanes-1:0][UcPosWidth-1:0] f2_lane_pos_q;
  logic         [BlockParcels:0][ParcelBits-1:0] f2_parcels_q;
  logic                                          skid_drop;
  logic                                          f2_early_done_q;
  logic                                          f2_drop;
  logic                                          f2_fire;
  logic                                          f2_empties;
  logic                                          f2_load;
  logic                                          skid_load;
  logic                                          early_taken;

  assign f1_out.block = f1_block;
  assign f1_out.entry = f1_entry_q;
  assign f1_out.lane_valid = lane_valid;
  assign f1_out.lane_uop = lane_uop;
  assign f1_out.lane_pos = lane_pos;
  assign f1_out.parcels = parcels;

  assign f2_drop = squash_i.valid && (squash_i.all || ftq_younger(
      f2_block_q.ptr, squash_i.keep_ptr
  ));
  assign skid_drop = squash_i.valid && (squash_i.all || ftq_younger(
      skid_q.block.ptr, squash_i.keep_ptr
  ));
  assign f2_fire = f2_valid_q && alloc_ready_i && !f2_drop;
  assign f2_empties = !f2_valid_q || f2_fire || f2_drop;
  assign early_taken = early_valid_o && squash_i.valid && !squash_i.all &&
      (squash_i.keep_ptr == f2_block_q.ptr);

  // F2 takes the skid entry first. F1 only moves while the skid entry is
  // empty, so the two never compete.
  assign f2_in = skid_valid_q ? skid_q : f1_out;
  assign f2_load = f2_empties && ((skid_valid_q && !skid_drop) || f1_move);
  assign skid_load = f1_move && !f2_empties;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q      <= 1'b0;
      f2_early_done_q <= 1'b0;
      skid_valid_q    <= 1'b0;
    end else begin
      if (f2_load) begin
        f2_valid_q      <= 1'b1;
        f2_early_done_q <= 1'b0;
      end else begin
        if (f2_fire || f2_drop) begin
          f2_valid_q <= 1'b0;
        end
        if (early_taken) begin
          f2_early_done_q <= 1'b1;
        end
      end

      if (skid_load) begin
        skid_valid_q <= 1'b1;
      end else if (f2_empties || skid_drop) begin
        skid_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_load) begin
      skid_q <= f1_out;
    end
    if (f2_load) begin
      f2_block_q      <= f2_in.block;
      f2_entry_q      <= f2_in.entry;
      f2_lane_valid_q <= f2_in.lane_valid;
      f2_lane_uop_q   <= f2_in.lane_uop;
      f2_lane_pos_q   <= f2_in.lane_pos;
      f2_parcels_q    <= f2_in.parcels;
    end
  end

  // ---------------------------------------------------------------------------
  // F2 check, allocation and micro-ops
  // ---------------------------------------------------------------------------
  logic     [BlockUopCntWidth-1:0] pd_count;
  logic     [      VaddrWidth-1:0] pd_first_pc;
  logic     [      VaddrWidth-1:0] pd_exit_pc;
  logic                            pd_fell_through;
  logic     [      VaddrWidth-1:0] pd_end_pc;
  logic                            pd_straddle;
  logic     [   MaxBlockInsns-1:0] pd_insn_valid;
  pd_insn_t [   MaxBlockInsns-1:0] pd_insn;
  logic                            pd_early_valid;

  cu_pdcheck u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s1_load_i     (1'b0),
      .s1_blk_i      ('0),
      .s1_parcels_i  ('0),
      .s1_fault_lo_i (FaultNone),
      .s1_fault_hi_i (FaultNone),
      .valid_i       (f2_valid_q),
      .blk_i         (f2_block_q),
      .parcels_i     (f2_parcels_q),
      .fault_lo_i    (FaultNone),
      .fault_hi_i    (FaultNone),
      .entry_i       (f2_entry_q),
      .alloc_slot_i  ('0),
      .count_o       (pd_count),
      .first_pc_o    (pd_first_pc),
      .exit_pc_o     (pd_exit_pc),
      .fell_through_o(pd_fell_through),
      .end_pc_o      (pd_end_pc),
      .straddle_o    (pd_straddle),
      .insn_valid_o  (pd_insn_valid),
      .insn_o        (pd_insn),
      .early_valid_o (pd_early_valid),
      .early_o       (early_o)
  );

  assign alloc_valid_o        = f2_valid_q;
  assign alloc_o.ptr          = f2_block_q.ptr;
  assign alloc_o.count        = pd_count;
  assign alloc_o.first_pc     = pd_first_pc;
  assign alloc_o.exit_pc      = pd_exit_pc;
  assign alloc_o.fell_through = pd_fell_through;
  assign alloc_o.from_fast    = 1'b1;

  assign early_valid_o        = pd_early_valid && !f2_early_done_q;
  assign end_valid_o          = f2_fire;
  assign end_pc_o             = pd_end_pc;
  assign end_straddle_o       = pd_straddle;
  assign ev_block_o           = f2_fire;

  // Offsets reach at most 17 parcels past the start, so one incrementer of the
  // upper bits serves every lane.
  logic [VaddrWidth-1:LowWidth] start_up_inc;
  assign start_up_inc = f2_block_q.start[VaddrWidth-1:LowWidth] + 1'b1;

  // The stored parcel was used up in F1.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int n = 0; n < Lanes; n++) begin
      uc_uop_t                  src;
      uop_t                     uop;
      logic    [  UcPosWidth:0] rel;
      logic    [    LowWidth:0] low;
      logic    [VaddrWidth-1:0] pc;
      src = f2_lane_uop_q[n];
      rel = (UcPosWidth + 1)'(f2_lane_pos_q[n]) - (UcPosWidth + 1)'(f2_block_q.start[UcIndexLow-1:1]);
      low = {1'b0, f2_block_q.start[LowWidth-1:0]} + (LowWidth + 1)'({rel, 1'b0});
      pc = {
        (low[LowWidth] ? start_up_inc : f2_block_q.start[VaddrWidth-1:LowWidth]), low[LowWidth-1:0]
      };

      uop = '0;
      uop.pc = {{(Xlen - VaddrWidth) {pc[VaddrWidth-1]}}, pc};
      uop.ftq = f2_block_q.ptr;
      uop.offset = BlockOffsetWidth'(rel);
      uop.rvc = src.rvc;
      uop.insn = src.insn;
      uop.uclass = src.uclass;
      uop.fn = src.fn;
      uop.funct3 = src.insn[14:12];
      uop.funct7 = src.insn[31:25];
      uop.word = src.word;
      uop.rd = src.rd;
      uop.rs1 = src.rs1;
      uop.rs2 = src.rs2;
      uop.rs3 = src.rs3;
      uop.imm = src.imm;
      uop.crack_idx = src.crack_idx;
      uop.crack_last = src.crack_last;
      uop.fault = FaultNone;
      uop.fault_second = 1'b0;
      uop.from_uc = 1'b1;
      for (int m = 0; m < MaxBlockInsns; m++) begin
        if (pd_insn_valid[m] && (pd_insn[m].offset == BlockOffsetWidth'(rel)) && src.crack_last) begin
          uop.pred_taken = pd_insn[m].pred_taken;
          uop.block_end  = pd_insn[m].block_end;
        end
      end
      alloc_uops_o[n] = uop;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  logic [Lanes-1:0] lanes_used;
  always_comb begin
    for (int n = 0; n < Lanes; n++) begin
      lanes_used[n] = BlockUopCntWidth'(n) < pd_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CU_ASSERT_KNOWN(ReadyKnown, ready_o)
  `CU_ASSERT_KNOWN(AllocValidKnown, alloc_valid_o)
  `CU_ASSERT_KNOWN(EarlyValidKnown, early_valid_o)
  `CU_ASSERT(FireIntoFree, fire_i |-> ready_o)
  `CU_ASSERT(FireLoads, fire_i |-> f1_load)
  `CU_ASSERT(ReadyEmpties, (f1_valid_q && ready_o) |-> (f1_move || f1_drop || bounce))
  // a path never takes a final record in the cycle it takes the block
  `CU_ASSERT(NoFinalAtFire, fire_i |-> !(final_valid_i && (final_i.ptr == block_i.ptr)))
  `CU_ASSERT(FireNotDropped, fire_i |-> !squash_i.valid)
  `CU_ASSERT(F2OlderThanF1, f1_valid_q && f2_valid_q |-> ftq_younger(f1_block_q.ptr, f2_block_q.ptr
                            ))
  `CU_ASSERT(SkidBehindF2, skid_valid_q |-> f2_valid_q && ftq_younger(skid_q.block.ptr,
                                                                      f2_block_q.ptr))
  `CU_ASSERT(SkidOlderThanF1, f1_valid_q && skid_valid_q |-> ftq_younger(f1_block_q.ptr,
                                                                         skid_q.block.ptr))
  `CU_ASSERT(SkidFinal, skid_valid_q |-> !skid_q.block.provisional)
  `CU_ASSERT(SkidHeld, skid_valid_q && !f2_empties && !skid_drop |=> skid_valid_q && $stable
                       (skid_q.block.ptr))
  `CU_ASSERT(OneLoadFromF1, !(f1_move && skid_valid_q))
  `CU_ASSERT(CancelOrBounce, !(cancel_valid_o && bounce))
  `CU_ASSERT(MoveOnlyFinal, f1_move |-> !f1_block.provisional)
  `CU_ASSERT(F2Final, f2_valid_q |-> !f2_block_q.provisional)
  `CU_ASSERT(AllocFromFast, alloc_valid_o |-> alloc_o.from_fast)
  `CU_ASSERT(AllocCountMax, alloc_valid_o |-> alloc_o.count <= BlockUopCntWidth'(MaxBlockUops))
  `CU_ASSERT(LanesCoverCount, f2_valid_q |-> &(f2_lane_valid_q | ~lanes_used))
  `CU_ASSERT(EarlyNamesF2, early_valid_o |-> f2_valid_q && (early_o.ptr == f2_block_q.ptr))
  `CU_ASSERT(AllocStable, (alloc_valid_o && !alloc_ready_i && !f2_drop) |=> (f2_valid_q && $stable
                          (alloc_o.ptr)))
  `CU_COVER(CoverBounce, bounce)
  `CU_COVER(CoverCancel, cancel_valid_o)
  `CU_COVER(CoverFullBlock, f2_fire && (pd_count == BlockUopCntWidth'(MaxBlockUops)))
  `CU_COVER(CoverFastEarly, early_valid_o)
  `CU_COVER(CoverF2Wait, f2_valid_q && !alloc_ready_i)
  `CU_COVER(CoverSkidUsed, skid_load)
  `CU_COVER(CoverSkidToF2, f2_load && skid_valid_q)

endmodule
