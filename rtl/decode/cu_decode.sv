// Instruction buffer and the six decoder lanes.
// Predecode writes up to 16 instructions a cycle into a 32-entry ring. In the
// next cycle the six oldest entries are decoded and as many as fit into the
// eight write ports go to the micro-op queue, in order and across block
// boundaries. A squash trims the ring to the blocks it keeps, and also drops
// this cycle's writes and arrivals that belong to younger blocks.

`include "cu_assert.svh"

module cu_decode
  import cu_pkg::*;
(
    input  logic                               clk_i,
    // The assertions sample rst_ni in their disable condition, and the lint
    // counts that as a synchronous use of the asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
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
  localparam int unsigned LaneCntWidth = $clog2(DecodeWidth + 1);
  // room for a full block, so predecode never has to split one
  localparam int unsigned ReadyLimit = BufDepth - MaxBlockInsns;
  // micro-op count of up to six lanes, two each
  localparam int unsigned UopCntWidth = $clog2(2 * DecodeWidth + 1);

  pd_insn_t [   BufDepth-1:0] buf_q;
  logic     [BufIdxWidth-1:0] head_q;
  logic     [BufIdxWidth-1:0] head_d;
  logic     [BufCntWidth-1:0] count_q;
  logic     [BufCntWidth-1:0] count_d;
  logic                       ready_q;
  logic                       ready_d;

  assign insn_ready_o = ready_q;

  // lane read
  pd_insn_t [DecodeWidth-1:0] lane_insn;
  logic     [DecodeWidth-1:0] lane_valid;

  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      lane_insn[i]  = buf_q[head_q+BufIdxWidth'(i)];
      lane_valid[i] = (count_q > BufCntWidth'(i));
    end
  end

  // decoders
  uopq_write_t [DecodeWidth-1:0][1:0] lane_wr;
  logic        [DecodeWidth-1:0]      lane_crack;

  for (genvar g = 0; g < DecodeWidth; g++) begin : gen_lane
    cu_decoder u_decoder (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .insn_i (lane_insn[g]),
        .wr_o   (lane_wr[g]),
        .crack_o(lane_crack[g])
    );
  end

  // write budget
  logic [ DecodeWidth-1:0][UopCntWidth-1:0] lane_base;
  logic [ UopCntWidth-1:0]                  uops_taken;
  logic [ DecodeWidth-1:0]                  lane_take;
  logic [LaneCntWidth-1:0]                  lanes_taken;

  always_comb begin
    logic [UopCntWidth-1:0] running;
    logic [UopCntWidth-1:0] next;
    running     = '0;
    uops_taken  = '0;
    lanes_taken = '0;
    for (int i = 0; i < DecodeWidth; i++) begin
      next         = running + UopCntWidth'(1) + UopCntWidth'(lane_crack[i]);
      lane_base[i] = running;
      lane_take[i] = lane_valid[i] && (next <= UopCntWidth'(DecodeWriteWidth));
      if (lane_take[i]) begin
        uops_taken  = next;
        lanes_taken = lanes_taken + 1'b1;
      end
      running = next;
    end
  end

  // squash of this cycle's lanes
  logic [DecodeWidth-1:0] lane_kill;

  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      lane_kill[i] = squash_i.valid &&
          (squash_i.all || ftq_younger(lane_insn[i].ftq, squash_i.keep_ptr));
    end
  end

  // write port compaction
  always_comb begin
    wr_valid_o = '0;
    wr_o       = '0;
    for (int k = 0; k < DecodeWriteWidth; k++) begin
      for (int i = 0; i < DecodeWidth; i++) begin
        if (lane_take[i] && lane_base[i] == UopCntWidth'(k)) begin
          wr_valid_o[k] = !lane_kill[i];
          wr_o[k]       = lane_wr[i][0];
        end
        if (lane_take[i] && lane_crack[i] && lane_base[i] + 1'b1 == UopCntWidth'(k)) begin
          wr_valid_o[k] = !lane_kill[i];
          wr_o[k]       = lane_wr[i][1];
        end
      end
    end
  end

  // arrivals
  logic [InCntWidth-1:0]  in_count;
  logic [BufIdxWidth-1:0] tail;
  logic [BufDepth-1:0]    buf_we;
  pd_insn_t [BufDepth-1:0] buf_d;

  always_comb begin
    in_count = '0;
    for (int j = 0; j < MaxBlockInsns; j++) begin
      in_count = in_count + InCntWidth'(insn_valid_i[j]);
    end
  end

  assign tail = head_q + count_q[BufIdxWidth-1:0];

  always_comb begin
    logic [BufIdxWidth-1:0] rel;
    for (int e = 0; e < BufDepth; e++) begin
      rel       = BufIdxWidth'(e) - tail;
      buf_we[e] = ready_q && !rel[BufIdxWidth-1] && insn_valid_i[rel[BufIdxWidth-2:0]];
      buf_d[e]  = insn_i[rel[BufIdxWidth-2:0]];
    end
  end

  // Survivors of a partial squash are counted rather than searched for. The
  // ring and each arrival group are in FTQ order, so the survivors are always
  // a prefix of the ring followed by a prefix of the arrivals.
  logic [BufCntWidth-1:0] buf_survive;
  logic [ InCntWidth-1:0] in_survive;

  always_comb begin
    logic [BufIdxWidth-1:0] rel;
    buf_survive = '0;
    for (int e = 0; e < BufDepth; e++) begin
      rel = BufIdxWidth'(e) - head_q;
      if ((BufCntWidth'(rel) < count_q) && !ftq_younger(buf_q[e].ftq, squash_i.keep_ptr)) begin
        buf_survive = buf_survive + 1'b1;
      end
    end
  end

  always_comb begin
    in_survive = '0;
    for (int j = 0; j < MaxBlockInsns; j++) begin
      if (insn_valid_i[j] && !ftq_younger(insn_i[j].ftq, squash_i.keep_ptr)) begin
        in_survive = in_survive + 1'b1;
      end
    end
  end

  // pointer update
  always_comb begin
    logic [BufCntWidth-1:0] kept;
    head_d = head_q + BufIdxWidth'(lanes_taken);
    kept   = count_q + (ready_q ? BufCntWidth'(in_count) : '0);

    if (squash_i.valid && squash_i.all) begin
      kept = '0;
    end else if (squash_i.valid && buf_survive != count_q) begin
      kept = buf_survive;
    end else if (squash_i.valid) begin
      kept = count_q + (ready_q ? BufCntWidth'(in_survive) : '0);
    end

    count_d = (kept > BufCntWidth'(lanes_taken)) ? kept - BufCntWidth'(lanes_taken) : '0;
    ready_d = (count_d <= BufCntWidth'(ReadyLimit));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      head_q  <= head_d;
      count_q <= count_d;
      ready_q <= ready_d;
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
  `CU_ASSERT(NoOverflow,
             (count_q + (ready_q ? BufCntWidth'(in_count) : '0)) <= BufCntWidth'(BufDepth))
  `CU_ASSERT(InputContiguous, (insn_valid_i & (insn_valid_i + MaxBlockInsns'(1))) == '0)
  `CU_ASSERT(WriteBudget, uops_taken <= UopCntWidth'(DecodeWriteWidth))
  `CU_ASSERT(WriteContiguous, (wr_valid_o & (wr_valid_o + DecodeWriteWidth'(1))) == '0)
  `CU_ASSERT(TakeContiguous, (lane_take & (lane_take + DecodeWidth'(1))) == '0)
  `CU_ASSERT(HeadFollowsTake, head_q == $past(head_q + BufIdxWidth'(lanes_taken)))
  `CU_ASSERT_KNOWN(ReadyKnown, insn_ready_o)
  `CU_ASSERT_KNOWN(ValidInKnown, insn_valid_i)
  `CU_ASSERT_KNOWN(WriteValidKnown, wr_valid_o)
  `CU_ASSERT_KNOWN(SquashKnown, squash_i.valid)

  for (genvar g = 0; g + 1 < DecodeWidth; g++) begin : gen_order_check
    `CU_ASSERT(LanesInFtqOrder,
               lane_valid[g+1] |-> !ftq_younger(lane_insn[g].ftq, lane_insn[g+1].ftq))
  end

  for (genvar g = 0; g < DecodeWriteWidth; g++) begin : gen_write_check
    `CU_ASSERT(WriteKnown, wr_valid_o[g] |-> !$isunknown(wr_o[g]))
  end

  `CU_COVER(SixDecoded, lanes_taken == LaneCntWidth'(DecodeWidth))
  `CU_COVER(EightWritten, wr_valid_o == '1)
  `CU_COVER(BudgetStopsLane, lane_valid[DecodeWidth-1] && !lane_take[DecodeWidth-1])
  `CU_COVER(PartialSquash, squash_i.valid && !squash_i.all && buf_survive != count_q)

endmodule
