`include "cu_assert.svh"

// Bimodal base predictor: two 2-bit counters per block start, one for each
// branch slot, in a one-port RAM. The read issued when P1 fires returns in P2,
// where we capture it at once because a later training write leaves the RAM
// output unknown. Training recomputes the whole counter word of a committed
// block from its prediction-time counters, so no read is needed to write.
module cu_bim
  import cu_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset synchronously in their disable clause,
    // which Verilator reports against the asynchronous flops.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                  p1_valid_i,
    // the counters are indexed by the parcel address bits of the block start
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [VaddrWidth-1:0] p1_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  p1_fire_i,
    input logic                  p2_fire_i,
    input logic                  flush_i,

    output logic [NumSlots-1:0]               p3_taken_o,
    output logic [NumSlots-1:0][CtrWidth-1:0] p3_ctr_o,

    input  train_t chk_i,
    output logic   chk_change_o,
    input  logic   wr_valid_i,
    input  train_t wr_i
);

  localparam int unsigned WordWidth = NumSlots * CtrWidth;
  localparam logic [CtrWidth-1:0] CtrMax = '1;
  localparam logic [CtrWidth-1:0] CtrMin = '0;

  typedef logic [NumSlots-1:0][CtrWidth-1:0] ctr_word_t;

  // New counter word of a committed block. A slot is trained when it holds a
  // conditional branch that the block executed: the resolved direction when
  // the resolve record names it, nothing when the record lies before it or the
  // slot sits behind the predicted-taken slot, and otherwise the predicted
  // direction, which was right.
  // The training record carries the whole FTQ entry, of which only the slots,
  // the prediction metadata and the resolve record matter here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctr_word_t train_word(input train_t train);
    ftq_entry_t entry;
    /* verilator lint_on UNUSEDSIGNAL */
    ctr_word_t  word;
    logic       executed;
    logic       taken;
    logic       after_taken;
    logic       is_cond;

    entry = train.entry;
    word  = entry.meta.bim_ctr;

    for (int unsigned s = 0; s < NumSlots; s++) begin
      is_cond = entry.slots[s].valid && (entry.slots[s].br_type == BrCond)
          && !(entry.resolve.valid && entry.resolve.false_slot[s]);
      after_taken = entry.taken && (32'(entry.taken_slot) < s);
      executed = !after_taken;
      taken = entry.meta.cond_pred[s];

      if (entry.resolve.valid) begin
        if (entry.slots[s].offset == entry.resolve.offset) begin
          // a trap or a non-branch at the slot's offset executed no branch
          executed = (entry.resolve.br_type == BrCond);
          taken = entry.resolve.taken;
        end else if (entry.slots[s].offset > entry.resolve.offset) begin
          executed = 1'b0;
        end
      end

      if (is_cond && executed) begin
        if (taken && (word[s] != CtrMax)) begin
          word[s] = word[s] + 1'b1;
        end else if (!taken && (word[s] != CtrMin)) begin
          word[s] = word[s] - 1'b1;
        end
      end
    end
    return word;
  endfunction

  // Training check and write word
  ctr_word_t wr_word;
  logic      wr_change;

  assign chk_change_o = (train_word(chk_i) != chk_i.entry.meta.bim_ctr);
  assign wr_word = train_word(wr_i);
  assign wr_change = (wr_word != wr_i.entry.meta.bim_ctr);

  // Counter RAM
  logic                   ram_req;
  logic [BimIdxWidth-1:0] ram_addr;
  logic [  WordWidth-1:0] ram_rdata;

  assign ram_req  = p1_fire_i || wr_valid_i;
  assign ram_addr = wr_valid_i ? wr_i.entry.start[BimIdxWidth:1] : p1_pc_i[BimIdxWidth:1];

  cu_ram_1p #(
      .Depth(BimEntries),
      .Width(WordWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (wr_valid_i),
      .addr_i (ram_addr),
      .wdata_i(wr_word),
      .rdata_o(ram_rdata)
  );

  // P2 capture and P3
  logic      read_q;
  logic      p2_valid_q;
  ctr_word_t p2_hold_q;
  ctr_word_t p2_ctr;
  ctr_word_t p3_ctr_q;

  assign p2_ctr = read_q ? ctr_word_t'(ram_rdata) : p2_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q     <= 1'b0;
      p2_valid_q <= 1'b0;
      p2_hold_q  <= '0;
      p3_ctr_q   <= '0;
    end else begin
      read_q <= p1_fire_i && !wr_valid_i;
      if (flush_i) begin
        p2_valid_q <= 1'b0;
      end else if (p1_fire_i) begin
        p2_valid_q <= 1'b1;
      end else if (p2_fire_i) begin
        p2_valid_q <= 1'b0;
      end
      if (read_q) begin
        p2_hold_q <= ctr_word_t'(ram_rdata);
      end
      if (p2_fire_i) begin
        p3_ctr_q <= p2_ctr;
      end
    end
  end

  always_comb begin
    p3_ctr_o = p3_ctr_q;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      p3_taken_o[s] = p3_ctr_q[s][CtrWidth-1];
    end
  end

  // Assertions
  `CU_ASSERT_KNOWN(P1FireKnown, p1_fire_i)
  `CU_ASSERT_KNOWN(P2FireKnown, p2_fire_i)
  `CU_ASSERT_KNOWN(FlushKnown, flush_i)
  `CU_ASSERT_KNOWN(WrValidKnown, wr_valid_i)
  `CU_ASSERT(FireNeedsBlock, p1_fire_i |-> p1_valid_i)
  `CU_ASSERT(P2FireNeedsBlock, p2_fire_i |-> p2_valid_q)
  `CU_ASSERT(NoReadDuringWrite, !(p1_fire_i && wr_valid_i))
  `CU_ASSERT(WriteChangesCounters, wr_valid_i |-> wr_change)
  `CU_COVER(CoverWrite, wr_valid_i)
  `CU_COVER(CoverP2Stall, p2_valid_q && !p2_fire_i && !flush_i)

endmodule
