`include "cu_assert.svh"

// Predecode and prediction check of the block held in S2. We mark instruction starts
// from the entry parcel, decode every start in parallel for its size, control
// transfer, target and fault, and cut the block at the first instruction that faults
// or disagrees with the prediction. The instructions that survive are packed into
// decoder lanes in order, each carrying its first placeholder.
module cu_pdcheck
  import cu_pkg::*;
#(
    localparam int unsigned ParcelBits = ParcelBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                          valid_i,
    input fetch_block_t                                  blk_i,
    input logic         [BlockParcels:0][ParcelBits-1:0] parcels_i,
    input fault_e                                        fault_lo_i,
    input fault_e                                        fault_hi_i,
    input logic                                          entry_i,
    input uopq_ptr_t                                     alloc_slot_i,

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
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpAmo = 7'b0101111;
  localparam logic [1:0] QuadC1 = 2'b01;
  localparam logic [1:0] QuadC2 = 2'b10;
  localparam logic [2:0] Funct3CJ = 3'b101;
  localparam logic [2:0] Funct3CJr = 3'b100;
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

  function automatic logic is_link(logic [4:0] r);
    return (r == 5'd1) || (r == 5'd5);
  endfunction

  // Offsets reach at most 17 parcels past a parcel-aligned start, so the low six bits
  // carry into the upper part at most once and one shared incrementer serves every pc.
  logic [VaddrWidth-1:LowWidth] start_up_inc;
  assign start_up_inc = blk_i.start[VaddrWidth-1:LowWidth] + 1'b1;

  function automatic logic [VaddrWidth-1:0] pc_at(logic [VaddrWidth-1:0] base,
                                                  logic [VaddrWidth-1:LowWidth] up_inc,
                                                  logic [BlockLenWidth-1:0] off);
    logic [LowWidth:0] low;
    low = {1'b0, base[LowWidth-1:0]} + (LowWidth + 1)'({off, 1'b0});
    return {(low[LowWidth] ? up_inc : base[VaddrWidth-1:LowWidth]), low[LowWidth-1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Per-parcel decode
  // ---------------------------------------------------------------------------
  logic     [   PcOffsets-1:0][VaddrWidth-1:0] pc;
  logic     [BlockParcels-1:0]                 is32;
  logic     [BlockParcels-1:0]                 is_jal;
  logic     [BlockParcels-1:0]                 is_direct;
  logic     [BlockParcels-1:0]                 crack;
  logic     [BlockParcels-1:0][VaddrWidth-1:0] target;
  br_type_e                                    real_type   [  BlockParcels];
  fault_e                                      parcel_fault[BlockParcels+1];
  fault_e                                      insn_fault  [  BlockParcels];
  logic     [BlockParcels-1:0]                 insn_second;

  always_comb begin
    for (int k = 0; k < PcOffsets; k++) begin
      pc[k] = pc_at(blk_i.start, start_up_inc, BlockLenWidth'(k));
    end

    for (int j = 0; j <= BlockParcels; j++) begin
      parcel_fault[j] = (BlockLenWidth'(blk_i.start[ShiftWidth:1]) + BlockLenWidth'(j) >=
                         BlockLenWidth'(HalfParcels)) ? fault_hi_i : fault_lo_i;
    end

    for (int k = 0; k < BlockParcels; k++) begin
      logic [ParcelBits-1:0] lo;
      logic [          31:0] word;
      logic [          31:0] imm;
      logic                  jal32;
      logic                  cj;
      logic                  jalr32;
      logic                  br32;
      logic                  cbr;
      logic                  cjr;
      logic                  cjalr;

      lo = parcels_i[k];
      word = {parcels_i[k+1], lo};
      is32[k] = (lo[1:0] == 2'b11);

      jal32 = is32[k] && (word[6:0] == OpJal);
      jalr32 = is32[k] && (word[6:0] == OpJalr) && (word[14:12] == 3'b000);
      br32 = is32[k] && (word[6:0] == OpBranch) && (word[14:13] != 2'b01);
      cj = (lo[1:0] == QuadC1) && (lo[15:13] == Funct3CJ);
      cbr = (lo[1:0] == QuadC1) && (lo[15:14] == 2'b11);
      cjr = (lo[1:0] == QuadC2) && (lo[15:13] == Funct3CJr) && (lo[11:7] != '0) && (lo[6:2] == '0);
      cjalr = cjr && lo[12];
      cjr = cjr && !lo[12];

      is_jal[k] = jal32 || cj;
      is_direct[k] = jal32 || cj || br32 || cbr;

      if (br32 || cbr) begin
        real_type[k] = BrCond;
      end else if (jal32) begin
        real_type[k] = is_link(word[11:7]) ? BrCall : BrJump;
      end else if (cj) begin
        real_type[k] = BrJump;
      end else if (jalr32) begin
        if (is_link(word[11:7])) begin
          real_type[k] = BrIndCall;
        end else begin
          real_type[k] = is_link(word[19:15]) ? BrRet : BrInd;
        end
      end else if (cjalr) begin
        real_type[k] = BrIndCall;
      end else if (cjr) begin
        real_type[k] = is_link(lo[11:7]) ? BrRet : BrInd;
      end else begin
        real_type[k] = BrNone;
      end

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
  logic [    BlockParcels-1:0] start_mark;
  logic [    BlockParcels-1:0] owned;
  logic [    BlockParcels-1:0] slot_here;
  logic [    BlockParcels-1:0] slot_match;
  logic [    BlockParcels-1:0] taken_here;
  logic                        taken_valid;
  logic [BlockOffsetWidth-1:0] taken_off;

  assign taken_valid = blk_i.taken && blk_i.slots[blk_i.taken_slot].valid;
  assign taken_off   = blk_i.slots[blk_i.taken_slot].offset;

  // The starts are chained from both possible entry parcels at once, so the
  // entry compare of the previous block's end does not delay the chain.
  logic [1:0][BlockParcels-1:0] chain_mark;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      chain_mark[e][0] = (e == 0);
      chain_mark[e][1] = (e == 1) || !is32[0];
      for (int k = 2; k < BlockParcels; k++) begin
        chain_mark[e][k] = (chain_mark[e][k-1] && !is32[k-1]) || (chain_mark[e][k-2] && is32[k-2]);
      end
    end
    start_mark = chain_mark[entry_i];

    for (int k = 0; k < BlockParcels; k++) begin
      logic in_block;
      in_block = BlockLenWidth'(k) < blk_i.len;
      owned[k] = start_mark[k] && in_block;
      slot_here[k] = 1'b0;
      slot_match[k] = 1'b0;
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (blk_i.slots[s].valid && (blk_i.slots[s].offset == BlockOffsetWidth'(k)) &&
            in_block) begin
          slot_here[k] = 1'b1;
          slot_match[k] = (real_type[k] != BrNone) && (blk_i.slots[s].br_type == real_type[k]) &&
              (blk_i.slots[s].rvc == !is32[k]);
        end
      end
      taken_here[k] = taken_valid && (taken_off == BlockOffsetWidth'(k)) && in_block;
    end
  end

  // ---------------------------------------------------------------------------
  // First point
  // ---------------------------------------------------------------------------
  // A fault wins over everything else in its instruction, then a missed jump, then a
  // wrong target, then a slot that holds no branch of its type.
  logic [BlockParcels-1:0] pt_fault;
  logic [BlockParcels-1:0] pt_jal;
  logic [BlockParcels-1:0] pt_target;
  logic [BlockParcels-1:0] pt_false;
  logic [BlockParcels-1:0] deliver;
  logic [BlockParcels-1:0] point_sel;
  logic                    pre_point;
  logic                    has_point;

  always_comb begin
    logic seen;
    for (int k = 0; k < BlockParcels; k++) begin
      logic second_slot;
      second_slot = (k + 1 < BlockParcels) ? slot_here[(k+1)%BlockParcels] : 1'b0;
      pt_fault[k] = insn_fault[k] != FaultNone;
      pt_jal[k] = !pt_fault[k] && is_jal[k] && !(taken_here[k] && slot_match[k]);
      pt_target[k] = !pt_fault[k] && !pt_jal[k] && taken_here[k] && slot_match[k] &&
          is_direct[k] && (target[k] != blk_i.target);
      pt_false[k]  = !pt_fault[k] && !pt_jal[k] && !pt_target[k] &&
          ((slot_here[k] && !slot_match[k]) || (is32[k] && second_slot));
    end

    // A slot on parcel 0 after a straddle lies in the previous block's instruction.
    pre_point = entry_i && slot_here[0];
    seen = pre_point;
    for (int k = 0; k < BlockParcels; k++) begin
      deliver[k]   = owned[k] && !seen;
      point_sel[k] = deliver[k] && (pt_fault[k] || pt_jal[k] || pt_target[k] || pt_false[k]);
      seen         = seen || point_sel[k];
    end
    has_point = seen;
  end

  // ---------------------------------------------------------------------------
  // Block outcome
  // ---------------------------------------------------------------------------
  logic     [BlockOffsetWidth-1:0] point_off;
  logic     [   BlockLenWidth-1:0] point_end;
  logic                            point_fault;
  logic                            point_taken;
  logic                            point_rvc;
  br_type_e                        point_type;
  logic     [      VaddrWidth-1:0] point_target;
  logic                            straddle_last;
  logic     [   BlockLenWidth-1:0] exit_off;
  logic     [   BlockLenWidth-1:0] eff_len;
  logic     [        NumSlots-1:0] slot_false;

  always_comb begin
    point_off    = '0;
    point_end    = BlockLenWidth'(1);
    point_fault  = 1'b0;
    point_taken  = 1'b0;
    point_rvc    = 1'b0;
    point_type   = BrNone;
    point_target = '0;
    for (int k = 0; k < BlockParcels; k++) begin
      if (point_sel[k]) begin
        point_off = BlockOffsetWidth'(k);
        point_end = BlockLenWidth'(k) + (is32[k] ? BlockLenWidth'(2) : BlockLenWidth'(1));
        point_fault = pt_fault[k];
        point_taken = pt_jal[k] || pt_target[k];
        point_rvc = !is32[k];
        point_type = point_taken ? real_type[k] : BrNone;
        point_target = target[k];
      end
    end
    if (!point_taken) begin
      point_target = pc_at(blk_i.start, start_up_inc, point_end);
    end

    straddle_last = 1'b0;
    for (int k = 0; k < BlockParcels; k++) begin
      if (owned[k] && is32[k] && (BlockLenWidth'(k + 1) == blk_i.len)) begin
        straddle_last = 1'b1;
      end
    end

    if (has_point) begin
      exit_off = point_end;
      eff_len  = (point_end > BlockLenWidth'(BlockParcels)) ? BlockLenWidth'(BlockParcels) :
          point_end;
      fell_through_o = !point_fault && !point_taken;
    end else begin
      exit_off = blk_i.len + BlockLenWidth'(straddle_last);
      eff_len = blk_i.len;
      fell_through_o = !blk_i.taken;
    end

    for (int s = 0; s < NumSlots; s++) begin
      logic [BlockOffsetWidth-1:0] off;
      off = blk_i.slots[s].offset;
      slot_false[s] = blk_i.slots[s].valid && (BlockLenWidth'(off) < blk_i.len) &&
          (!start_mark[off] || !slot_match[off]) &&
          (!has_point || (BlockLenWidth'(off) < point_end));
    end
  end

  assign first_pc_o         = pc[entry_i];
  assign exit_pc_o          = pc[exit_off];
  assign end_pc_o           = pc[eff_len];
  assign straddle_o         = fell_through_o && (exit_off > eff_len);

  assign early_valid_o      = valid_i && has_point && !point_fault;
  assign early_o.ptr        = blk_i.ptr;
  assign early_o.offset     = point_off;
  assign early_o.len        = eff_len;
  assign early_o.br_type    = point_type;
  assign early_o.rvc        = point_rvc;
  assign early_o.taken      = point_taken;
  assign early_o.target     = point_target;
  assign early_o.false_slot = slot_false;

  // ---------------------------------------------------------------------------
  // Micro-op count and decoder lanes
  // ---------------------------------------------------------------------------
  // Lanes and placeholders are counted over the owned starts, not the
  // delivered ones. The delivered starts are a prefix of the owned starts, so
  // both counts agree wherever an instruction is delivered, and the lane data
  // does not wait for the prediction check. We count along both start chains
  // and let the entry compare pick one at the end, as for the starts.
  logic     [             1:0][    BlockParcels-1:0][   MaxBlockInsns-1:0] chain_pick;
  logic     [             1:0][    BlockParcels-1:0][BlockUopCntWidth-1:0] chain_uops;
  logic     [BlockParcels-1:0][BlockUopCntWidth-1:0]                       uop_before;
  logic     [BlockParcels-1:0]                                             last_insn;
  logic     [BlockParcels-1:0][   MaxBlockInsns-1:0]                       lane_pick;
  pd_insn_t [BlockParcels-1:0]                                             rec;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      logic [   MaxBlockInsns-1:0] rank_next;
      logic [BlockUopCntWidth-1:0] uops_next;
      rank_next = MaxBlockInsns'(1);
      uops_next = '0;
      for (int k = 0; k < BlockParcels; k++) begin
        logic owned_here;
        owned_here = chain_mark[e][k] && (BlockLenWidth'(k) < blk_i.len);
        chain_pick[e][k] = rank_next & {MaxBlockInsns{owned_here}};
        chain_uops[e][k] = uops_next;
        if (owned_here) begin
          rank_next = rank_next << 1;
          uops_next = uops_next +
              ((crack[k] && !pt_fault[k]) ? BlockUopCntWidth'(2) : BlockUopCntWidth'(1));
        end
      end
    end
    lane_pick  = chain_pick[entry_i];
    uop_before = chain_uops[entry_i];
  end

  always_comb begin
    logic [BlockUopCntWidth-1:0] uops;
    logic                        later;
    uops = '0;
    for (int k = 0; k < BlockParcels; k++) begin
      if (deliver[k]) begin
        uops = uops + ((crack[k] && !pt_fault[k]) ? BlockUopCntWidth'(2) : BlockUopCntWidth'(1));
      end
    end
    count_o = uops;

    // A delivered instruction is the last one when it is the cut point or no
    // owned start follows it, which keeps the cut chain out of this bit.
    later   = 1'b0;
    for (int k = BlockParcels - 1; k >= 0; k--) begin
      last_insn[k] = deliver[k] && (point_sel[k] || !later);
      later = later || owned[k];
    end

    for (int k = 0; k < BlockParcels; k++) begin
      rec[k].pc = pc[k];
      rec[k].ftq = blk_i.ptr;
      rec[k].offset = BlockOffsetWidth'(k);
      rec[k].bits         = is32[k] ? {parcels_i[k+1], parcels_i[k]} :
          {{(32 - ParcelBits) {1'b0}}, parcels_i[k]};
      rec[k].rvc = !is32[k];
      rec[k].fault = insn_fault[k];
      rec[k].fault_second = insn_second[k];
      rec[k].pred_taken = point_sel[k] ? (pt_jal[k] || pt_target[k]) : taken_here[k];
      rec[k].block_end = last_insn[k];
      rec[k].slot = alloc_slot_i + uopq_ptr_t'(uop_before[k]);
    end
  end

  // Lane n takes the owned instruction of rank n, and is valid when that
  // instruction is delivered. Lanes past the delivered ones may carry data.
  // Every lane carries the block's pointer straight from the register, so the
  // decoders' squash check does not wait for the lane selection.
  always_comb begin
    for (int n = 0; n < MaxBlockInsns; n++) begin
      insn_valid_o[n] = 1'b0;
      insn_o[n] = '0;
      for (int k = n; k < BlockParcels; k++) begin
        if (lane_pick[k][n]) begin
          insn_valid_o[n] = valid_i && deliver[k];
          insn_o[n] = insn_o[n] | rec[k];
        end
      end
      insn_o[n].ftq = blk_i.ptr;
    end
  end

  // lowest owned start that is not delivered
  logic [BlockParcels-1:0] cut;
  logic [BlockParcels-1:0] first_cut;

  assign cut = owned & ~deliver;
  assign first_cut = cut & (~cut + 1'b1);

  logic unused_blk;
  assign unused_blk = ^{blk_i.provisional, blk_i.trans, blk_i.start[0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CU_ASSERT(CountWithinBlock, valid_i |-> count_o <= BlockUopCntWidth'(MaxBlockUops))
  `CU_ASSERT(LanesContiguous, valid_i |-> $onehot0(insn_valid_o + 1'b1))
  `CU_ASSERT_ONEHOT0(OnePoint, {pre_point, point_sel})
  `CU_ASSERT(DeliveredOwned, valid_i |-> (deliver & ~owned) == '0)
  `CU_ASSERT(DeliveredArePrefix, valid_i |-> (deliver & ~(first_cut - 1'b1)) == '0)
  `CU_ASSERT(ParcelAligned, valid_i |-> !blk_i.start[0])
  `CU_ASSERT(LenNonZero, valid_i |-> blk_i.len != '0 && blk_i.len <= BlockLenWidth'(BlockParcels))
  `CU_COVER(FullBlockUops, valid_i && count_o == BlockUopCntWidth'(MaxBlockUops))
  `CU_COVER(EarlyTaken, early_valid_o && early_o.taken)
  `CU_COVER(EarlyFalseSlot, early_valid_o && !early_o.taken)

endmodule
