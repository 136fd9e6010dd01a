`include "cu_assert.svh"

// Speculative global history with its folded and path forms. The last 512
// history bits sit in a circular buffer indexed by the bit count, and the
// checkpoint carries the count, the newest bits, the path, the folds and the
// next two bits to leave each fold. A restart or repair therefore updates the
// folds from the checkpoint alone, with no buffer read behind the late record,
// and the buffer write of the new bits is registered and lands a cycle later.
module cu_ghist
  import cu_pkg::*;
  import cu_tage_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      spec_valid_i,
    input hist_upd_t spec_i,

    input logic       repair_valid_i,
    input hist_ckpt_t repair_ckpt_i,
    input hist_upd_t  repair_upd_i,

    input logic       restart_valid_i,
    input hist_ckpt_t restart_ckpt_i,
    input hist_upd_t  restart_upd_i,

    output hist_ckpt_t ckpt_o
);

  localparam int unsigned IdxFoldWidth = TageIdxWidth;
  localparam int unsigned Tag0FoldWidth = TageTagWidth;
  localparam int unsigned Tag1FoldWidth = TageTag1Width;
  localparam int unsigned FoldMaxWidth = TageTagWidth;
  localparam int unsigned FoldPosWidth = $clog2(FoldMaxWidth);
  localparam int unsigned UpdBits = HistUpdBits;
  localparam int unsigned MaxUpdCount = 2;

  // one step of the usual TAGE folding
  function automatic logic [FoldMaxWidth-1:0] fold_shift(
      input logic [FoldMaxWidth-1:0] fold, input int unsigned width,
      input logic [FoldPosWidth-1:0] out_pos, input logic new_bit, input logic old_bit);
    logic [FoldMaxWidth-1:0] result;
    result = '0;
    for (int unsigned b = 0; b < FoldMaxWidth; b++) begin
      if (b < width) begin
        result[b] = (b == 0) ? fold[width-1] : fold[b-1];
      end
    end
    result[0] = result[0] ^ new_bit;
    result[out_pos] = result[out_pos] ^ old_bit;
    return result;
  endfunction

  function automatic logic [FoldMaxWidth-1:0] fold_update(
      input logic [FoldMaxWidth-1:0] fold, input int unsigned width,
      input logic [FoldPosWidth-1:0] out_pos, input logic [1:0] count,
      input logic [UpdBits-1:0] new_bits, input logic [UpdBits-1:0] old_bits);
    logic [FoldMaxWidth-1:0] result;
    result = fold;
    for (int unsigned b = 0; b < UpdBits; b++) begin
      if (b < 32'(count)) begin
        result = fold_shift(result, width, out_pos, new_bits[b], old_bits[b]);
      end
    end
    return result;
  endfunction

  logic       [GhistBufLen-1:0] hist_q;
  hist_ckpt_t                   state_q;
  hist_ckpt_t                   state_d;
  hist_ckpt_t                   current;

  // Source and update
  hist_ckpt_t                   base;
  hist_upd_t                    upd;
  tage_fold_t [ TageTables-1:0] folds_d;

  always_comb begin
    if (restart_valid_i) begin
      base = restart_ckpt_i;
      upd  = restart_upd_i;
    end else if (repair_valid_i) begin
      base = repair_ckpt_i;
      upd  = repair_upd_i;
    end else begin
      base = current;
      upd  = spec_valid_i ? spec_i : '0;
    end
  end

  // Folds
  for (genvar t = 0; t < TageTables; t++) begin : g_fold
    localparam int unsigned Len = TageHistLen[t];
    localparam int unsigned IdxOutPos = Len % IdxFoldWidth;
    localparam int unsigned Tag0OutPos = Len % Tag0FoldWidth;
    localparam int unsigned Tag1OutPos = Len % Tag1FoldWidth;

    assign folds_d[t].idx = IdxFoldWidth'(fold_update(
        FoldMaxWidth'(base.folds[t].idx),
        IdxFoldWidth,
        FoldPosWidth'(IdxOutPos),
        upd.count,
        upd.bits,
        base.leaving[t]
    ));
    assign folds_d[t].tag0 = Tag0FoldWidth'(fold_update(
        FoldMaxWidth'(base.folds[t].tag0),
        Tag0FoldWidth,
        FoldPosWidth'(Tag0OutPos),
        upd.count,
        upd.bits,
        base.leaving[t]
    ));
    assign folds_d[t].tag1 = Tag1FoldWidth'(fold_update(
        FoldMaxWidth'(base.folds[t].tag1),
        Tag1FoldWidth,
        FoldPosWidth'(Tag1OutPos),
        upd.count,
        upd.bits,
        base.leaving[t]
    ));

    // leaving bits of the current state, read from the buffer behind the
    // registered count
    always_comb begin
      for (int unsigned b = 0; b < UpdBits; b++) begin
        current.leaving[t][b] = hist_q[state_q.ptr+GhistPtrWidth'(b)-GhistPtrWidth'(Len)];
      end
    end
  end

  always_comb begin
    current.ptr    = state_q.ptr;
    current.recent = state_q.recent;
    current.path   = state_q.path;
    current.folds  = state_q.folds;
  end

  // Count, newest bits and path
  always_comb begin
    state_d.ptr     = base.ptr + GhistPtrWidth'(upd.count);
    state_d.folds   = folds_d;
    state_d.leaving = '0;
    state_d.recent  = base.recent;
    for (int unsigned b = 0; b < UpdBits; b++) begin
      if (b < 32'(upd.count)) begin
        state_d.recent = {state_d.recent[GhistRecentWidth-2:0], upd.bits[b]};
      end
    end
    state_d.path = base.path;
    if (upd.path_valid) begin
      state_d.path = {base.path[PathHistWidth-2:0], 1'b0} ^ upd.path_pc[PathHistWidth:1];
    end
  end

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else begin
      state_q <= state_d;
    end
  end

  // Buffer write, one cycle late. The leaving bits lie at least seven bits
  // behind the count and the bits still waiting here are the newest two, so a
  // read never needs them.
  logic [GhistPtrWidth-1:0] pend_pos_q;
  logic [              1:0] pend_count_q;
  logic [      UpdBits-1:0] pend_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_pos_q   <= '0;
      pend_count_q <= '0;
      pend_bits_q  <= '0;
    end else begin
      pend_pos_q   <= base.ptr;
      pend_count_q <= upd.count;
      pend_bits_q  <= upd.bits;
    end
  end

  // The buffer is reset so that the bits leaving a fold window are known from
  // the start, matching the all-zero folds.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q <= '0;
    end else begin
      for (int unsigned b = 0; b < UpdBits; b++) begin
        if (b < 32'(pend_count_q)) begin
          hist_q[pend_pos_q+GhistPtrWidth'(b)] <= pend_bits_q[b];
        end
      end
    end
  end

  assign ckpt_o = current;

  // A tag fold as wide as the index fold holds the same bits, so the tag would
  // tell apart no history that the index does not, and a loop exit could share
  // its entry with an earlier trip.
  if ((IdxFoldWidth == Tag0FoldWidth) || (IdxFoldWidth == Tag1FoldWidth)) begin : g_width_check
    $error("cu_ghist: the index fold must differ in width from both tag folds");
  end

  // Assertions
  `CU_ASSERT_KNOWN(SpecValidKnown, spec_valid_i)
  `CU_ASSERT_KNOWN(RepairValidKnown, repair_valid_i)
  `CU_ASSERT_KNOWN(RestartValidKnown, restart_valid_i)
  `CU_ASSERT_KNOWN(CkptKnown, ckpt_o)
  `CU_ASSERT(SpecCountLegal, spec_valid_i |-> (32'(spec_i.count) <= MaxUpdCount))
  `CU_ASSERT(RepairCountLegal, repair_valid_i |-> (32'(repair_upd_i.count) <= MaxUpdCount))
  `CU_ASSERT(RestartCountLegal, restart_valid_i |-> (32'(restart_upd_i.count) <= MaxUpdCount))
  `CU_ASSERT(RestartWins, restart_valid_i |=> (state_q.ptr == $past
                          (restart_ckpt_i.ptr + GhistPtrWidth'(restart_upd_i.count))))
  `CU_ASSERT(RepairBeatsSpec, (repair_valid_i && !restart_valid_i) |=> (state_q.ptr == $past
                              (repair_ckpt_i.ptr + GhistPtrWidth'(repair_upd_i.count))))
  `CU_ASSERT(HoldWhenIdle, !(spec_valid_i || repair_valid_i || restart_valid_i) |=> $stable(state_q
                                                                                               ))
  `CU_COVER(CoverRestartTwoBits, restart_valid_i && (restart_upd_i.count == 2'd2))
  `CU_COVER(CoverRepairAndSpec, repair_valid_i && spec_valid_i)

endmodule
