// Instruction buffer and the six decoder lanes. Predecode writes up to 16
// instructions a cycle into a 32-entry ring, and the write expands compressed
// instructions and marks the AMOs that crack. In the next cycle the six oldest
// entries are read through one-hot selects registered the cycle before, decoded
// and packed in order into the eight queue write ports, across block
// boundaries. A squash with all empties the ring and stops this cycle's writes,
// and any squash drops this cycle's arrivals if it drops their block.

`include "cu_assert.svh"

module cu_decode
  import cu_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic        [   MaxBlockInsns-1:0] insn_valid_i,
    input  pd_insn_t    [   MaxBlockInsns-1:0] insn_i,
    output logic                               insn_ready_o,
    input  squash_t                            squash_i,
    output logic        [DecodeWriteWidth-1:0] wr_valid_o,
    output uopq_write_t [DecodeWriteWidth-1:0] wr_o
);

  localparam int unsigned BufDepth = 32;
  localparam int unsigned BufIdxWidth = $clog2(BufDepth);
  localparam int unsigned BufCntWidth = BufIdxWidth + 1;
  localparam int unsigned InCntWidth = $clog2(MaxBlockInsns + 1);
  localparam int unsigned InIdxWidth = $clog2(MaxBlockInsns);
  localparam int unsigned LaneCntWidth = $clog2(DecodeWidth + 1);
  // room for a full block, so predecode never has to split one
  localparam int unsigned ReadyLimit = BufDepth - MaxBlockInsns;
  // micro-op count of up to six lanes, two each
  localparam int unsigned UopCntWidth = $clog2(2 * DecodeWidth + 1);

  localparam logic [6:0] OpAmo = 7'b0101111;
  localparam logic [2:0] F3Word = 3'b010;
  localparam logic [2:0] F3Double = 3'b011;
  localparam logic [4:0] AmoLr = 5'b00010;
  localparam logic [4:0] AmoSc = 5'b00011;
  localparam logic [4:0] AmoAdd = 5'b00000;
  localparam logic [4:0] AmoSwap = 5'b00001;
  localparam logic [4:0] AmoXor = 5'b00100;
  localparam logic [4:0] AmoOr = 5'b01000;
  localparam logic [4:0] AmoAnd = 5'b01100;
  localparam logic [4:0] AmoMin = 5'b10000;
  localparam logic [4:0] AmoMax = 5'b10100;
  localparam logic [4:0] AmoMinu = 5'b11000;
  localparam logic [4:0] AmoMaxu = 5'b11100;

  // one prepared instruction of the ring
  typedef struct packed {
    pd_insn_t insn;
    logic     rvc_illegal;
    logic     crack;
  } entry_t;

  entry_t [   BufDepth-1:0]               buf_q;
  logic   [BufIdxWidth-1:0]               head_q;
  logic   [BufIdxWidth-1:0]               head_d;
  logic   [BufCntWidth-1:0]               count_q;
  logic   [BufCntWidth-1:0]               count_d;
  logic                                   ready_q;
  logic                                   ready_d;
  // lane i reads entry head_q + i, with one select register set per lane to
  // keep the fanout of each select down
  logic   [DecodeWidth-1:0][BufDepth-1:0] lane_sel_q;
  logic   [DecodeWidth-1:0][BufDepth-1:0] lane_sel_d;

  assign insn_ready_o = ready_q;

  // AMOs other than lr and sc crack into two micro-ops, and a compressed or
  // faulting instruction never cracks.
  function automatic logic cracks(logic [4:0] funct5, logic [2:0] funct3, logic [6:0] opcode,
                                  logic rvc, fault_e fault);
    logic rmw;
    unique case (funct5)
      AmoAdd, AmoSwap, AmoXor, AmoOr, AmoAnd, AmoMin, AmoMax, AmoMinu, AmoMaxu: rmw = 1'b1;
      default: rmw = 1'b0;
    endcase
    return !rvc && (fault == FaultNone) && (opcode == OpAmo) &&
        (funct3 == F3Word || funct3 == F3Double) && rmw;
  endfunction

  entry_t [MaxBlockInsns-1:0] arrival;

  for (genvar j = 0; j < MaxBlockInsns; j++) begin : gen_prep
    logic [31:0] expanded;
    logic        illegal;

    cu_rvc_expand u_rvc_expand (
        .parcel_i (insn_i[j].bits[15:0]),
        .insn_o   (expanded),
        .illegal_o(illegal)
    );

    always_comb begin
      arrival[j].insn = insn_i[j];
      arrival[j].rvc_illegal = insn_i[j].rvc && illegal;
      arrival[j].crack = cracks(
        insn_i[j].bits[31:27],
        insn_i[j].bits[14:12],
        insn_i[j].bits[6:0],
        insn_i[j].rvc,
        insn_i[j].fault
      );
      // an illegal compressed instruction keeps its raw parcel for the micro-op
      if (insn_i[j].rvc && !illegal) begin
        arrival[j].insn.bits = expanded;
      end
    end
  end

  // lane read
  entry_t [DecodeWidth-1:0] lane_ent;
  logic   [DecodeWidth-1:0] lane_valid;

  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      lane_ent[i] = '0;
      for (int e = 0; e < BufDepth; e++) begin
        lane_ent[i] = lane_ent[i] | (buf_q[e] & {$bits(entry_t) {lane_sel_q[i][e]}});
      end
      lane_valid[i] = (count_q > BufCntWidth'(i));
    end
  end

  // decoders
  uopq_write_t [DecodeWidth-1:0][1:0] lane_wr;
  logic        [DecodeWidth-1:0]      lane_crack;

  for (genvar g = 0; g < DecodeWidth; g++) begin : gen_lane
    // an entry that was never written may hold any crack bit
    assign lane_crack[g] = lane_ent[g].crack && lane_valid[g];

    cu_decoder u_decoder (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .insn_i       (lane_ent[g].insn),
        .rvc_illegal_i(lane_ent[g].rvc_illegal),
        .crack_i      (lane_crack[g]),
        .wr_o         (lane_wr[g])
    );
  end

  // Write budget. Lane i starts at port i plus the cracks before it, so the
  // first four lanes always fit the eight ports.
  logic [ DecodeWidth-1:0][UopCntWidth-1:0] lane_base;
  logic [ DecodeWidth-1:0]                  lane_take;
  logic [LaneCntWidth-1:0]                  lanes_taken;
  logic [ UopCntWidth-1:0]                  uops_taken;

  always_comb begin
    logic [UopCntWidth-1:0] cracks_before;
    logic [UopCntWidth-1:0] next;
    cracks_before = '0;
    lanes_taken   = '0;
    uops_taken    = '0;
    for (int i = 0; i < DecodeWidth; i++) begin
      lane_base[i]  = UopCntWidth'(i) + cracks_before;
      next          = lane_base[i] + UopCntWidth'(1) + UopCntWidth'(lane_crack[i]);
      lane_take[i]  = lane_valid[i] && (next <= UopCntWidth'(DecodeWriteWidth));
      cracks_before = cracks_before + UopCntWidth'(lane_crack[i]);
      if (lane_take[i]) begin
        lanes_taken = LaneCntWidth'(i + 1);
        uops_taken  = next;
      end
    end
  end

  // Only a squash with all stops the lanes' writes. A squash without it never
  // reaches a block in the ring (PartialSquashKeepsRing below).
  logic                   ring_flush;
  logic [DecodeWidth-1:0] lane_write;

  assign ring_flush = squash_i.valid && squash_i.all;
  assign lane_write = lane_take & {DecodeWidth{!ring_flush}};

  // port compaction
  always_comb begin
    wr_valid_o = '0;
    wr_o       = '0;
    for (int k = 0; k < DecodeWriteWidth; k++) begin
      for (int i = 0; i < DecodeWidth; i++) begin
        if (lane_take[i] && lane_base[i] == UopCntWidth'(k)) begin
          wr_valid_o[k] = lane_write[i];
          wr_o[k]       = lane_wr[i][0];
        end
        if (lane_take[i] && lane_crack[i] && lane_base[i] + 1'b1 == UopCntWidth'(k)) begin
          wr_valid_o[k] = lane_write[i];
          wr_o[k]       = lane_wr[i][1];
        end
      end
    end
  end

  // arrivals
  logic   [ InCntWidth-1:0] in_count;
  logic   [BufIdxWidth-1:0] tail;
  logic   [   BufDepth-1:0] buf_we;
  entry_t [   BufDepth-1:0] buf_d;

  // the valid lanes are contiguous from lane 0, so the count is where they end
  always_comb begin
    in_count = '0;
    for (int j = 0; j < MaxBlockInsns; j++) begin
      if (insn_valid_i[j] && (j + 1 == MaxBlockInsns || !insn_valid_i[(j+1)%MaxBlockInsns])) begin
        in_count = in_count | InCntWidth'(j + 1);
      end
    end
  end

  assign tail = head_q + count_q[BufIdxWidth-1:0];

  // We write the whole free window behind the tail, valid or not, so the write
  // enables come from registers and do not wait for predecode's lane valids.
  // Ready guarantees the window is free, and the count decides what is live.

  always_comb begin
    logic [BufIdxWidth-1:0] rel;
    for (int e = 0; e < BufDepth; e++) begin
      rel       = BufIdxWidth'(e) - tail;
      buf_we[e] = ready_q && !rel[BufIdxWidth-1];
      buf_d[e]  = arrival[rel[BufIdxWidth-2:0]];
    end
  end

  // every arrival group is one block
  logic in_dropped;

  assign in_dropped = ftq_younger(insn_i[0].ftq, squash_i.keep_ptr);

  // Pointer update. The ring's own count is settled first, from registers and
  // the squash, and the arrivals are added last because predecode's lane
  // valids come late in the cycle. Ready then compares the room left against
  // the arrivals by looking at one lane valid: the lanes are contiguous from
  // lane 0, so more than room arrivals means lane room is valid.
  logic [BufCntWidth-1:0] ring_d;
  logic [BufCntWidth-1:0] ring_room;
  logic                   ring_ready;
  logic                   in_accept;

  always_comb begin
    logic [BufCntWidth-1:0] ring_kept;
    head_d = head_q + BufIdxWidth'(lanes_taken);

    ring_kept = count_q;
    in_accept = ready_q;
    if (ring_flush) begin
      ring_kept = '0;
      in_accept = 1'b0;
    end else if (squash_i.valid && in_dropped) begin
      in_accept = 1'b0;
    end

    ring_d = (ring_kept > BufCntWidth'(lanes_taken)) ? ring_kept - BufCntWidth'(lanes_taken) : '0;
    ring_ready = (ring_d <= BufCntWidth'(ReadyLimit));
    ring_room = BufCntWidth'(ReadyLimit) - ring_d;

    count_d = ring_d + (in_accept ? BufCntWidth'(in_count) : '0);
    ready_d = ring_ready && (!in_accept || ring_room >= BufCntWidth'(MaxBlockInsns) ||
                             !insn_valid_i[ring_room[InIdxWidth-1:0]]);

    for (int i = 0; i < DecodeWidth; i++) begin
      for (int e = 0; e < BufDepth; e++) begin
        lane_sel_d[i][e] = (head_d + BufIdxWidth'(i) == BufIdxWidth'(e));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
      ready_q <= 1'b0;
      for (int i = 0; i < DecodeWidth; i++) begin
        lane_sel_q[i] <= BufDepth'(1) << i;
      end
    end else begin
      head_q     <= head_d;
      count_q    <= count_d;
      ready_q    <= ready_d;
      lane_sel_q <= lane_sel_d;
    end
  end

  // instruction storage, no reset
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < BufDepth; e++) begin
      if (buf_we[e]) begin
        buf_q[e] <= buf_d[e];
      end
    end
  end

  // checks
  `CU_ASSERT(CountInRange, count_q <= BufCntWidth'(BufDepth))
  `CU_ASSERT(ReadyMeansRoom, ready_q |-> (count_q <= BufCntWidth'(ReadyLimit)))
  `CU_ASSERT(ReadyMatchesCount, ready_d == (count_d <= BufCntWidth'(ReadyLimit)))
  `CU_ASSERT(NoOverflow,
             (count_q + (ready_q ? BufCntWidth'(in_count) : '0)) <= BufCntWidth'(BufDepth))
  `CU_ASSERT(InputContiguous, (insn_valid_i & (insn_valid_i + MaxBlockInsns'(1))) == '0)
  `CU_ASSERT(InCountIsPopcount, 32'(in_count) == $countones(insn_valid_i))
  `CU_ASSERT(WriteBudget, uops_taken <= UopCntWidth'(DecodeWriteWidth))
  `CU_ASSERT(WriteContiguous, (wr_valid_o & (wr_valid_o + DecodeWriteWidth'(1))) == '0)
  `CU_ASSERT(TakeContiguous, (lane_take & (lane_take + DecodeWidth'(1))) == '0)
  `CU_ASSERT(HeadFollowsTake, head_q == $past(head_q + BufIdxWidth'(lanes_taken)))
  `CU_ASSERT_KNOWN(ReadyKnown, insn_ready_o)
  `CU_ASSERT_KNOWN(ValidInKnown, insn_valid_i)
  `CU_ASSERT_KNOWN(WriteValidKnown, wr_valid_o)
  `CU_ASSERT_KNOWN(SquashKnown, squash_i.valid)

  for (genvar g = 0; g < DecodeWidth; g++) begin : gen_lane_check
    `CU_ASSERT(LaneSelOneHot, $onehot(lane_sel_q[g]))
    `CU_ASSERT(LaneSelFollowsHead, lane_sel_q[g][head_q+BufIdxWidth'(g)])
    `CU_ASSERT(CrackIsAmo, lane_crack[g] |-> (lane_wr[g][0].uop.uclass == UcAmo))
    `CU_ASSERT(UncrackedAmoIsLrSc,
               (lane_valid[g] && !lane_crack[g] && lane_wr[g][0].uop.uclass == UcAmo) |->
               (lane_wr[g][0].uop.insn[31:27] == AmoLr || lane_wr[g][0].uop.insn[31:27] == AmoSc))
    // every expansion the expander calls legal decodes as legal, so the bits of
    // an illegal compressed micro-op are always its raw parcel
    `CU_ASSERT(ExpansionLegal,
               (lane_valid[g] && lane_ent[g].insn.rvc && !lane_ent[g].rvc_illegal &&
                lane_ent[g].insn.fault == FaultNone) |->
               (lane_wr[g][0].uop.uclass != UcIllegal))
  end

  for (genvar g = 0; g + 1 < DecodeWidth; g++) begin : gen_order_check
    `CU_ASSERT(LanesInFtqOrder,
               lane_valid[g+1] |-> !ftq_younger(lane_ent[g].insn.ftq, lane_ent[g+1].insn.ftq))
  end

`ifndef CU_SYNTHESIS
  // The ring holds only blocks that have allocated. A squash without all keeps
  // a block that was still in S2 or F2 when its redirect was raised or refused,
  // so every block it drops reaches us in the squash cycle at the earliest.
  logic ring_dropped;
  logic ring_holds_kept;

  always_comb begin
    logic [BufIdxWidth-1:0] rel;
    ring_dropped    = 1'b0;
    ring_holds_kept = 1'b0;
    for (int e = 0; e < BufDepth; e++) begin
      rel = BufIdxWidth'(e) - head_q;
      if ((BufCntWidth'(rel) < count_q) && ftq_younger(buf_q[e].insn.ftq, squash_i.keep_ptr)) begin
        ring_dropped = 1'b1;
      end
      if ((BufCntWidth'(rel) < count_q) && (buf_q[e].insn.ftq == squash_i.keep_ptr)) begin
        ring_holds_kept = 1'b1;
      end
    end
  end

  `CU_ASSERT(PartialSquashKeepsRing, (squash_i.valid && !squash_i.all) |-> !ring_dropped)
  // shows the check above is not vacuous
  `CU_COVER(SquashKeepsRingBlock, squash_i.valid && !squash_i.all && ring_holds_kept)
`endif

  for (genvar j = 1; j < MaxBlockInsns; j++) begin : gen_group_check
    `CU_ASSERT(ArrivalsOneBlock, insn_valid_i[j] |-> (insn_i[j].ftq == insn_i[0].ftq))
  end

  for (genvar g = 0; g < DecodeWriteWidth; g++) begin : gen_write_check
    `CU_ASSERT(WriteKnown, wr_valid_o[g] |-> !$isunknown(wr_o[g]))
  end

  `CU_COVER(SixDecoded, lanes_taken == LaneCntWidth'(DecodeWidth))
  `CU_COVER(EightWritten, wr_valid_o == '1)
  `CU_COVER(BudgetStopsLane, lane_valid[DecodeWidth-1] && !lane_take[DecodeWidth-1])
  `CU_COVER(ArrivalsDropped, squash_i.valid && !squash_i.all && in_dropped && |insn_valid_i)

endmodule
