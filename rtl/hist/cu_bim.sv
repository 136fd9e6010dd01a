`include "cu_assert.svh"

// Bimodal base predictor: two 2-bit counters per block start, one for each
// branch slot, in a one-port RAM. The read issued when P1 fires returns in P2,
// where we capture it at once because a later training write leaves the RAM
// output unknown. Training recomputes the whole counter word of a committed
// block from its prediction-time counters, so no read is needed to write.
module cu_bim
  import cu_pkg::*;
  import cu_tage_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the counters are indexed by the parcel address bits of the block start
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [VaddrWidth-1:0] p1_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  p1_fire_i,

    output logic [NumSlots-1:0][CtrWidth-1:0] p2_ctr_o,

    input  train_t                              chk_i,
    output logic                                chk_change_o,
    output logic   [NumSlots-1:0][CtrWidth-1:0] chk_word_o,
    input  logic                                wr_valid_i,
    input  train_t                              wr_i
);

  localparam int unsigned WordWidth = NumSlots * CtrWidth;
  localparam logic [CtrWidth-1:0] CtrMax = '1;
  localparam logic [CtrWidth-1:0] CtrMin = '0;

  typedef logic [NumSlots-1:0][CtrWidth-1:0] ctr_word_t;

  // New counter word of a committed block. Only blocks that no tagged entry
  // predicted train the base, each executed conditional slot towards its
  // direction.
  // The training record carries the whole FTQ entry, of which only the slots,
  // the prediction metadata and the resolve record matter here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctr_word_t train_word(input train_t train);
    /* verilator lint_on UNUSEDSIGNAL */
    ctr_word_t     word;
    slot_outcome_t outcome;

    word    = train.entry.meta.bim_ctr;
    outcome = slot_outcome(train.entry);
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (outcome.trained[s] && (train.entry.meta.tage.provider == '0)) begin
        if (outcome.taken[s] && (word[s] != CtrMax)) begin
          word[s] = word[s] + 1'b1;
        end else if (!outcome.taken[s] && (word[s] != CtrMin)) begin
          word[s] = word[s] - 1'b1;
        end
      end
    end
    return word;
  endfunction

  // Training check and write word
  ctr_word_t wr_word;
  logic      wr_change;

  assign chk_word_o = train_word(chk_i);
  assign chk_change_o = (chk_word_o != chk_i.entry.meta.bim_ctr);
  assign wr_word = train_word(wr_i);
  assign wr_change = (wr_word != wr_i.entry.meta.bim_ctr);

  // Counter RAM
  logic                   ram_req;
  logic                   ram_we;
  logic [BimIdxWidth-1:0] ram_addr;
  logic [  WordWidth-1:0] ram_rdata;

  assign ram_we   = wr_valid_i && wr_change;
  assign ram_req  = p1_fire_i || ram_we;
  assign ram_addr = ram_we ? wr_i.entry.start[BimIdxWidth:1] : p1_pc_i[BimIdxWidth:1];

  cu_ram_1p #(
      .Depth(BimEntries),
      .Width(WordWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(wr_word),
      .rdata_o(ram_rdata)
  );

  // P2 capture
  logic      read_q;
  ctr_word_t hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      hold_q <= '0;
    end else begin
      read_q <= p1_fire_i && !wr_valid_i;
      if (read_q) begin
        hold_q <= ctr_word_t'(ram_rdata);
      end
    end
  end

  assign p2_ctr_o = read_q ? ctr_word_t'(ram_rdata) : hold_q;

  // Assertions
  `CU_ASSERT_KNOWN(P1FireKnown, p1_fire_i)
  `CU_ASSERT_KNOWN(WrValidKnown, wr_valid_i)
  `CU_ASSERT(NoReadDuringWrite, !(p1_fire_i && wr_valid_i))
  `CU_COVER(CoverWrite, ram_we)

endmodule
