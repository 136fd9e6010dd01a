`include "cu_assert.svh"

// Predecode and prediction check of a block. We mark instruction starts from both
// possible entry parcels, decode every start in parallel for its size, control
// transfer, target and fault, and cut the block at the first instruction that faults
// or disagrees with the prediction. With CheckInS1 set the check runs on the block
// entering S2 and is registered with it, so that S2 only picks the result of its
// entry parcel and packs the surviving instructions into decoder lanes.
module cu_pdcheck
  import cu_pkg::*;
#(
    parameter bit CheckInS1 = 1'b0,
    localparam int unsigned ParcelBits = ParcelBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // block loaded into S2 this cycle, used when CheckInS1 is set
    input logic                                          s1_load_i,
    input fetch_block_t                                  s1_blk_i,
    input logic         [BlockParcels:0][ParcelBits-1:0] s1_parcels_i,
    input fault_e                                        s1_fault_lo_i,
    input fault_e                                        s1_fault_hi_i,

    input logic                                                        valid_i,
    input fetch_block_t                                                blk_i,
    input logic         [              BlockParcels:0][ParcelBits-1:0] parcels_i,
    input fault_e                                                      fault_lo_i,
    input fault_e                                                      fault_hi_i,
    input logic                                                        entry_i,
    input uopq_ptr_t                                                   alloc_slot_i,
    // upper bits of blk_i's start plus one, used when CheckInS1 is clear
    input logic         [VaddrWidth-1:LineOffsetWidth]                 up_inc_i,

    // allocation record
    output logic [BlockUopCntWidth-1:0] count_o,
    output logic [      VaddrWidth-1:0] first_pc_o,
    output logic [      VaddrWidth-1:0] exit_pc_o,
    output logic                        fell_through_o,

    // what the next block needs to find its entry parcel
    output logic [VaddrWidth-1:0] end_pc_o,
    output logic                  straddle_o,

    output logic     [MaxBlockInsns-1:0] insn_valid_o,
    output pd_insn_t [MaxBlockInsns-1:0] insn_o,

    output logic            early_valid_o,
    output early_redirect_t early_o
);

  localparam int unsigned PcOffsets = BlockParcels + 2;
  localparam int unsigned LowWidth = LineOffsetWidth;
  localparam int unsigned HalfParcels = HalfLineBytes / ParcelBytes;
  localparam int unsigned ShiftWidth = $clog2(HalfParcels);

  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpAmo = 7'b0101111;
  localparam logic [1:0] QuadC1 = 2'b01;
  localparam logic [2:0] Funct3CJ = 3'b101;
  localparam logic [2:0] Funct3Word = 3'b010;
  localparam logic [2:0] Funct3Double = 3'b011;
  localparam logic [4:0] AmoAdd = 5'b00000;
  localparam logic [4:0] AmoSwap = 5'b00001;
  localparam logic [4:0] AmoXor = 5'b00100;
  localparam logic [4:0] AmoOr = 5'b01000;
  localparam logic [4:0] AmoAnd = 5'b01100;
  localparam logic [4:0] AmoMin = 5'b10000;
  localparam logic [4:0] AmoMax = 5'b10100;
  localparam logic [4:0] AmoMinu = 5'b11000;
  localparam logic [4:0] AmoMaxu = 5'b11100;

  // Offsets reach at most 17 parcels past a parcel-aligned start, so the low six bits
  // carry into the upper part at most once and one shared incrementer serves every pc.
  function automatic logic [VaddrWidth-1:0] pc_at(logic [VaddrWidth-1:0] base,
                                                  logic [VaddrWidth-1:LowWidth] up_inc,
                                                  logic [BlockLenWidth-1:0] off);
    logic [LowWidth:0] low;
    low = {1'b0, base[LowWidth-1:0]} + (LowWidth + 1)'({off, 1'b0});
    return {(low[LowWidth] ? up_inc : base[VaddrWidth-1:LowWidth]), low[LowWidth-1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Block under check
  // ---------------------------------------------------------------------------
  fetch_block_t                                  chk_blk;
  logic         [BlockParcels:0][ParcelBits-1:0] chk_parcels;
  fault_e                                        chk_fault_lo;
  fault_e                                        chk_fault_hi;
  pd_check_t                                     check;
  pd_check_t                                     held;

  if (CheckInS1) begin : gen_check_s1
    pd_check_t check_q;

    assign chk_blk      = s1_blk_i;
    assign chk_parcels  = s1_parcels_i;
    assign chk_fault_lo = s1_fault_lo_i;
    assign chk_fault_hi = s1_fault_hi_i;

    always_ff @(posedge clk_i) begin
      if (s1_load_i) begin
        check_q <= check;
      end
    end
    assign held = check_q;

    // the faults of the S2 block travel in the check record
    logic unused_s2_faults;
    assign unused_s2_faults = ^{fault_lo_i, fault_hi_i};
  end else begin : gen_check_s2
    assign chk_blk      = blk_i;
    assign chk_parcels  = parcels_i;
    assign chk_fault_lo = fault_lo_i;
    assign chk_fault_hi = fault_hi_i;
    assign held         = check;

    logic unused_s1;
    assign unused_s1 = ^{s1_load_i, s1_blk_i, s1_parcels_i, s1_fault_lo_i, s1_fault_hi_i};
  end

  // The S2 check's block is a register, so its caller registers the
  // incremented upper bits beside it and keeps the incrementer off the check.
  logic [VaddrWidth-1:LowWidth] start_up_inc;
  logic [VaddrWidth-1:LowWidth] up_inc;

  if (CheckInS1) begin : gen_up_inc_s1
    assign start_up_inc = chk_blk.start[VaddrWidth-1:LowWidth] + 1'b1;
    assign up_inc = blk_i.start[VaddrWidth-1:LowWidth] + 1'b1;

    logic unused_up_inc;
    assign unused_up_inc = ^up_inc_i;
  end else begin : gen_up_inc_s2
    assign start_up_inc = up_inc_i;
    assign up_inc = up_inc_i;
  end

  // ---------------------------------------------------------------------------
  // Per-parcel decode
  // ---------------------------------------------------------------------------
  logic     [   PcOffsets-1:0][VaddrWidth-1:0] pc;
  logic     [BlockParcels-1:0]                 is32;
  logic     [BlockParcels-1:0]                 is_jal;
  logic     [BlockParcels-1:0]                 is_direct;
  logic     [BlockParcels-1:0]                 crack;
  logic     [BlockParcels-1:0][VaddrWidth-1:0] target;
  logic     [BlockParcels-1:0]                 target_hit;
  br_type_e                                    real_type   [  BlockParcels];
  fault_e                                      parcel_fault[BlockParcels+1];
  fault_e                                      insn_fault  [  BlockParcels];
  logic     [BlockParcels-1:0]                 insn_second;

  always_comb begin
    for (int k = 0; k < PcOffsets; k++) begin
      pc[k] = pc_at(chk_blk.start, start_up_inc, BlockLenWidth'(k));
    end

    for (int j = 0; j <= BlockParcels; j++) begin
      parcel_fault[j] = (BlockLenWidth'(chk_blk.start[ShiftWidth:1]) + BlockLenWidth'(j) >=
                         BlockLenWidth'(HalfParcels)) ? chk_fault_hi : chk_fault_lo;
    end

    for (int k = 0; k < BlockParcels; k++) begin
      logic [ParcelBits-1:0] lo;
      logic [          31:0] word;
      logic [          31:0] imm;
      logic                  jal32;
      logic                  cj;
      logic                  br32;
      logic                  cbr;

      lo = chk_parcels[k];
      word = {chk_parcels[k+1], lo};
      is32[k] = (lo[1:0] == 2'b11);

      jal32 = is32[k] && (word[6:0] == OpJal);
      br32 = is32[k] && (word[6:0] == OpBranch) && (word[14:13] != 2'b01);
      cj = (lo[1:0] == QuadC1) && (lo[15:13] == Funct3CJ);
      cbr = (lo[1:0] == QuadC1) && (lo[15:14] == 2'b11);

      is_jal[k] = jal32 || cj;
      is_direct[k] = jal32 || cj || br32 || cbr;

      real_type[k] = cu_insn_pkg::insn_br_type(word, !is32[k]);

      if (jal32) begin
        imm = {{12{word[31]}}, word[19:12], word[20], word[30:21], 1'b0};
      end else if (br32) begin
        imm = {{20{word[31]}}, word[7], word[30:25], word[11:8], 1'b0};
      end else if (cj) begin
        imm = {{21{lo[12]}}, lo[8], lo[10:9], lo[6], lo[7], lo[2], lo[11], lo[5:3], 1'b0};
      end else begin
        imm = {{24{lo[12]}}, lo[6:5], lo[2], lo[11:10], lo[4:3], 1'b0};
      end
      target[k] = pc[k] + {{(VaddrWidth - 32) {imm[31]}}, imm};

      // We compare the offset with the predicted target minus the pc, which is
      // ready long before the bytes, rather than waiting for the adder.
      target_hit[k] = ({{(VaddrWidth - 32) {imm[31]}}, imm} == chk_blk.target - pc[k]);

      crack[k] = is32[k] && (word[6:0] == OpAmo) &&
          ((word[14:12] == Funct3Word) || (word[14:12] == Funct3Double)) &&
          (word[31:27] inside {AmoAdd, AmoSwap, AmoXor, AmoOr, AmoAnd, AmoMin, AmoMax,
                               AmoMinu, AmoMaxu});
    end

    for (int k = 0; k < BlockParcels; k++) begin
      fault_e second;
      second = is32[k] ? parcel_fault[k+1] : FaultNone;
      insn_fault[k] = (parcel_fault[k] != FaultNone) ? parcel_fault[k] : second;
      insn_second[k] = (parcel_fault[k] == FaultNone) && (second != FaultNone);
    end
  end

  // ---------------------------------------------------------------------------
  // Instruction starts and slots
  // ---------------------------------------------------------------------------
  logic [                 1:0][BlockParcels-1:0] chain_mark;
  logic [                 1:0][BlockParcels-1:0] owned;
  logic [    BlockParcels-1:0]                   in_block;
  logic [    BlockParcels-1:0]                   slot_here;
  logic [    BlockParcels-1:0]                   slot_match;
  logic [    BlockParcels-1:0]                   taken_here;
  logic                                          taken_valid;
  logic [BlockOffsetWidth-1:0]                   taken_off;

  assign taken_valid = chk_blk.taken && chk_blk.slots[chk_blk.taken_slot].valid;
  assign taken_off   = chk_blk.slots[chk_blk.taken_slot].offset;

  // Both entry parcels are checked, because the entry compare needs the end of
  // the block ahead, which is only known in S2.
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      chain_mark[e][0] = (e == 0);
      chain_mark[e][1] = (e == 1) || !is32[0];
      for (int k = 2; k < BlockParcels; k++) begin
        chain_mark[e][k] = (chain_mark[e][k-1] && !is32[k-1]) || (chain_mark[e][k-2] && is32[k-2]);
      end
    end

    for (int k = 0; k < BlockParcels; k++) begin
      in_block[k] = BlockLenWidth'(k) < chk_blk.len;
      for (int e = 0; e < 2; e++) begin
        owned[e][k] = chain_mark[e][k] && in_block[k];
      end
      slot_here[k]  = 1'b0;
      slot_match[k] = 1'b0;
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (chk_blk.slots[s].valid && (chk_blk.slots[s].offset == BlockOffsetWidth'(k)) &&
            in_block[k]) begin
          slot_here[k] = 1'b1;
          slot_match[k] = (real_type[k] != BrNone) && (chk_blk.slots[s].br_type == real_type[k]) &&
              (chk_blk.slots[s].rvc == !is32[k]);
        end
      end
      taken_here[k] = taken_valid && (taken_off == BlockOffsetWidth'(k)) && in_block[k];
    end
  end

  // ---------------------------------------------------------------------------
  // First point
  // ---------------------------------------------------------------------------
  // A fault wins over everything else in its instruction, then a missed jump, then a
  // wrong target, then a slot that holds no branch of its type.
  logic [BlockParcels-1:0]                   pt_fault;
  logic [BlockParcels-1:0]                   pt_jal;
  logic [BlockParcels-1:0]                   pt_target;
  logic [BlockParcels-1:0]                   pt_false;
  logic [BlockParcels-1:0]                   pt_any;
  logic [             1:0][BlockParcels-1:0] deliver;
  logic [             1:0][BlockParcels-1:0] point_sel;
  logic [             1:0]                   pre_point;
  logic [             1:0]                   has_point;

  always_comb begin
    for (int k = 0; k < BlockParcels; k++) begin
      logic second_slot;
      second_slot = (k + 1 < BlockParcels) ? slot_here[(k+1)%BlockParcels] : 1'b0;
      pt_fault[k] = insn_fault[k] != FaultNone;
      pt_jal[k] = !pt_fault[k] && is_jal[k] && !(taken_here[k] && slot_match[k]);
      pt_target[k] = !pt_fault[k] && !pt_jal[k] && taken_here[k] && slot_match[k] &&
          is_direct[k] && !target_hit[k];
      pt_false[k]  = !pt_fault[k] && !pt_jal[k] && !pt_target[k] &&
          ((slot_here[k] && !slot_match[k]) || (is32[k] && second_slot));
      pt_any[k] = pt_fault[k] || pt_jal[k] || pt_target[k] || pt_false[k];
    end

    // An owned start is delivered when no owned start before it has a point, so
    // each start looks at all earlier ones at once rather than down a chain.
    // A slot on parcel 0 after a straddle lies in the previous block's instruction.
    for (int e = 0; e < 2; e++) begin
      logic [BlockParcels-1:0] found;
      pre_point[e] = (e == 1) && slot_here[0];
      found = owned[e] & pt_any;
      for (int k = 0; k < BlockParcels; k++) begin
        logic [BlockParcels-1:0] below;
        below = (BlockParcels'(1) << k) - 1'b1;
        deliver[e][k] = owned[e][k] && !pre_point[e] && !(|(found & below));
        point_sel[e][k] = deliver[e][k] && pt_any[k];
      end
      has_point[e] = pre_point[e] || (|found);
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-op count and decoder lanes
  // ---------------------------------------------------------------------------
  // Lanes and placeholders are counted over the owned starts, not the
  // delivered ones. The delivered starts are a prefix of the owned starts, so
  // both counts agree wherever an instruction is delivered, and the lanes do
  // not wait for the cut. The block's count is the count before the cut point
  // plus the point itself, so it does not add up behind the cut either.
  logic [             1:0][    BlockParcels-1:0][   MaxBlockInsns-1:0] chain_pick;
  logic [             1:0][    BlockParcels-1:0][BlockUopCntWidth-1:0] chain_uops;
  logic [             1:0][BlockUopCntWidth-1:0]                       owned_uops;
  logic [             1:0][    BlockParcels-1:0]                       last_insn;
  logic [BlockParcels-1:0][BlockUopCntWidth-1:0]                       weight;
  logic [BlockParcels-1:0][      VaddrWidth-1:0]                       redirect_pc;

  always_comb begin
    for (int k = 0; k < BlockParcels; k++) begin
      weight[k] = (crack[k] && !pt_fault[k]) ? BlockUopCntWidth'(2) : BlockUopCntWidth'(1);
      redirect_pc[k] = (pt_jal[k] || pt_target[k]) ? target[k] : (is32[k] ? pc[k+2] : pc[k+1]);
    end

    for (int e = 0; e < 2; e++) begin
      logic [MaxBlockInsns-1:0] rank_next;
      logic                     later;
      rank_next = MaxBlockInsns'(1);
      for (int k = 0; k < BlockParcels; k++) begin
        chain_pick[e][k] = rank_next & {MaxBlockInsns{owned[e][k]}};
        if (owned[e][k]) begin
          rank_next = rank_next << 1;
        end
      end

      // Each parcel sums the weights before it on its own rather than taking the
      // running sum, so the sums map to adder trees instead of one long chain.
      for (int k = 0; k < BlockParcels; k++) begin
        chain_uops[e][k] = '0;
        for (int j = 0; j < k; j++) begin
          chain_uops[e][k] = chain_uops[e][k] + (owned[e][j] ? weight[j] : '0);
        end
      end
      owned_uops[e] = chain_uops[e][BlockParcels-1] +
          (owned[e][BlockParcels-1] ? weight[BlockParcels-1] : '0);

      // A delivered instruction is the last one when it is the cut point or no
      // owned start follows it, which keeps the cut chain out of this bit.
      later = 1'b0;
      for (int k = BlockParcels - 1; k >= 0; k--) begin
        last_insn[e][k] = deliver[e][k] && (point_sel[e][k] || !later);
        later = later || owned[e][k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block outcome
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      logic                     point_fault;
      logic                     straddle_last;
      logic [BlockLenWidth-1:0] point_end;
      logic [BlockLenWidth-1:0] exit_off;
      logic [BlockLenWidth-1:0] eff_len;
      logic                     fell_through;

      point_end = BlockLenWidth'(1);
      point_fault = 1'b0;
      check.outcome[e].point_offset = '0;
      check.outcome[e].point_taken = 1'b0;
      check.outcome[e].point_rvc = 1'b0;
      check.outcome[e].point_type = BrNone;
      check.outcome[e].point_target = (|point_sel[e]) ? '0 : pc[1];
      for (int k = 0; k < BlockParcels; k++) begin
        if (point_sel[e][k]) begin
          point_end = BlockLenWidth'(k) + (is32[k] ? BlockLenWidth'(2) : BlockLenWidth'(1));
          point_fault = pt_fault[k];
          check.outcome[e].point_offset = BlockOffsetWidth'(k);
          check.outcome[e].point_taken = pt_jal[k] || pt_target[k];
          check.outcome[e].point_rvc = !is32[k];
          check.outcome[e].point_type = (pt_jal[k] || pt_target[k]) ? real_type[k] : BrNone;
          check.outcome[e].point_target = redirect_pc[k];
        end
      end

      straddle_last = 1'b0;
      for (int k = 0; k < BlockParcels; k++) begin
        if (owned[e][k] && is32[k] && (BlockLenWidth'(k + 1) == chk_blk.len)) begin
          straddle_last = 1'b1;
        end
      end

      if (has_point[e]) begin
        exit_off = point_end;
        eff_len = (point_end > BlockLenWidth'(BlockParcels)) ? BlockLenWidth'(BlockParcels) :
            point_end;
        fell_through = !point_fault && !check.outcome[e].point_taken;
      end else begin
        exit_off = chk_blk.len + BlockLenWidth'(straddle_last);
        eff_len = chk_blk.len;
        fell_through = !chk_blk.taken;
      end
      check.outcome[e].exit_len = exit_off;
      check.outcome[e].end_len = eff_len;
      check.outcome[e].fell_through = fell_through;
      check.outcome[e].straddle = fell_through && (exit_off > eff_len);
      check.outcome[e].early = has_point[e] && !point_fault;

      for (int s = 0; s < NumSlots; s++) begin
        logic [BlockOffsetWidth-1:0] off;
        off = chk_blk.slots[s].offset;
        check.outcome[e].false_slot[s] = chk_blk.slots[s].valid &&
            (BlockLenWidth'(off) < chk_blk.len) && (!chain_mark[e][off] || !slot_match[off]) &&
            (!has_point[e] || (BlockLenWidth'(off) < point_end));
      end

      check.outcome[e].count = has_point[e] ? '0 : owned_uops[e];
      for (int k = 0; k < BlockParcels; k++) begin
        if (point_sel[e][k]) begin
          check.outcome[e].count = chain_uops[e][k] + weight[k];
        end
      end

      // Lane n takes the owned instruction of rank n, and is valid when that
      // instruction is delivered. Lanes past the delivered ones may carry data.
      for (int n = 0; n < MaxBlockInsns; n++) begin
        check.outcome[e].lane_valid[n]  = 1'b0;
        check.outcome[e].lane_taken[n]  = 1'b0;
        check.outcome[e].lane_end[n]    = 1'b0;
        check.outcome[e].lane_offset[n] = '0;
        check.outcome[e].lane_uops[n]   = '0;
        for (int k = n; k < BlockParcels; k++) begin
          if (chain_pick[e][k][n]) begin
            check.outcome[e].lane_valid[n] = deliver[e][k];
            check.outcome[e].lane_taken[n] = point_sel[e][k] ? (pt_jal[k] || pt_target[k]) :
                taken_here[k];
            check.outcome[e].lane_end[n] = last_insn[e][k];
            check.outcome[e].lane_offset[n] = BlockOffsetWidth'(k);
            check.outcome[e].lane_uops[n] = chain_uops[e][k];
          end
        end
      end
    end

    for (int k = 0; k < BlockParcels; k++) begin
      check.fault[k] = insn_fault[k];
      check.fault_second[k] = insn_second[k];
    end
  end


  // ---------------------------------------------------------------------------
  // Result for the entry parcel
  // ---------------------------------------------------------------------------
  pd_outcome_t result;

  assign result = held.outcome[entry_i];

  assign count_o = result.count;
  assign first_pc_o = pc_at(blk_i.start, up_inc, BlockLenWidth'(entry_i));
  assign exit_pc_o = pc_at(blk_i.start, up_inc, result.exit_len);
  assign fell_through_o = result.fell_through;
  assign end_pc_o = pc_at(blk_i.start, up_inc, result.end_len);
  assign straddle_o = result.straddle;

  assign early_valid_o = valid_i && result.early;
  assign early_o.ptr = blk_i.ptr;
  assign early_o.offset = result.point_offset;
  assign early_o.len = result.end_len;
  assign early_o.br_type = result.point_type;
  assign early_o.rvc = result.point_rvc;
  assign early_o.taken = result.point_taken;
  assign early_o.target = result.point_target;
  assign early_o.false_slot = result.false_slot;

  // Every lane carries the block's pointer straight from the register, so the
  // decoders' squash check does not wait for the lane selection.
  always_comb begin
    for (int n = 0; n < MaxBlockInsns; n++) begin
      logic [BlockOffsetWidth-1:0] k;
      logic [      ParcelBits-1:0] lo;
      logic                        wide;
      k = result.lane_offset[n];
      lo = parcels_i[k];
      wide = (lo[1:0] == 2'b11);
      insn_valid_o[n] = valid_i && result.lane_valid[n];
      insn_o[n].pc = pc_at(blk_i.start, up_inc, BlockLenWidth'(k));
      insn_o[n].ftq = blk_i.ptr;
      insn_o[n].offset = k;
      insn_o[n].bits = wide ? {parcels_i[k+1], lo} : {{(32 - ParcelBits) {1'b0}}, lo};
      insn_o[n].rvc = !wide;
      insn_o[n].fault = held.fault[k];
      insn_o[n].fault_second = held.fault_second[k];
      insn_o[n].pred_taken = result.lane_taken[n];
      insn_o[n].block_end = result.lane_end[n];
      insn_o[n].slot = alloc_slot_i + uopq_ptr_t'(result.lane_uops[n]);
    end
  end

  logic unused_blk;
  assign unused_blk = ^{blk_i.provisional, blk_i.p2_offer, blk_i.trans, blk_i.len, blk_i.slots,
                        blk_i.taken, blk_i.taken_slot, blk_i.target, chk_blk.ptr,
                        chk_blk.provisional, chk_blk.p2_offer, chk_blk.trans, chk_blk.start[0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < 2; e++) begin : gen_entry_asserts
    // lowest owned start that is not delivered
    logic [BlockParcels-1:0] cut;
    logic [BlockParcels-1:0] first_cut;

    assign cut = owned[e] & ~deliver[e];
    assign first_cut = cut & (~cut + 1'b1);

    `CU_ASSERT_ONEHOT0(OnePoint, {pre_point[e], point_sel[e]})
    `CU_ASSERT(DeliveredOwned, (deliver[e] & ~owned[e]) == '0)
    `CU_ASSERT(DeliveredArePrefix, (deliver[e] & ~(first_cut - 1'b1)) == '0)
  end

  `CU_ASSERT(CountWithinBlock, valid_i |-> count_o <= BlockUopCntWidth'(MaxBlockUops))
  `CU_ASSERT(LanesContiguous, valid_i |-> $onehot0(insn_valid_o + 1'b1))
  `CU_ASSERT(ParcelAligned, valid_i |-> !blk_i.start[0])
  `CU_ASSERT(UpIncGiven,
             !CheckInS1 && valid_i |-> up_inc_i == blk_i.start[VaddrWidth-1:LowWidth] + 1'b1)
  `CU_ASSERT(LenNonZero, valid_i |-> blk_i.len != '0 && blk_i.len <= BlockLenWidth'(BlockParcels))
  `CU_COVER(FullBlockUops, valid_i && count_o == BlockUopCntWidth'(MaxBlockUops))
  `CU_COVER(EarlyTaken, early_valid_o && early_o.taken)
  `CU_COVER(EarlyFalseSlot, early_valid_o && !early_o.taken)

endmodule
