`include "cu_assert.svh"

// One bank of the micro-op queue, in which row r holds queue entry 8r + b. A row
// takes the decoder port or the fast lane that selects it, and the read output is
// the row named by a one-hot select from cu_uopq.
module cu_uopq_bank
  import cu_pkg::*;
  import cu_uopq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input uopq_entry_t [DecodeWriteWidth-1:0]                       slow_entry_i,
    input logic        [    UopqBankRows-1:0][DecodeWriteWidth-1:0] slow_row_i,

    input uopq_entry_t [MaxBlockUops-1:0]                     fast_entry_i,
    input logic        [   UopqBanks-1:0]                     fast_offset_i,
    input logic        [UopqBankRows-1:0][UopqFastGroups-1:0] fast_row_i,

    input  logic        [UopqBankRows-1:0] read_row_i,
    output uopq_entry_t                    read_entry_o
);

  uopq_entry_t [  UopqBankRows-1:0] mem_q;
  uopq_entry_t [  UopqBankRows-1:0] entry_d;
  logic        [  UopqBankRows-1:0] entry_write;
  uopq_entry_t [UopqFastGroups-1:0] fast_lane;

  // fast lane of each group
  always_comb begin
    for (int g = 0; g < UopqFastGroups; g++) begin
      fast_lane[g] = '0;
      for (int k = 0; k < UopqBanks; k++) begin
        uopq_entry_t lane;
        lane = (g * UopqBanks + k < MaxBlockUops) ? fast_entry_i[g*UopqBanks+k] : '0;
        fast_lane[g] = fast_lane[g] | (lane & {$bits(uopq_entry_t) {fast_offset_i[k]}});
      end
    end
  end

  // write select
  always_comb begin
    for (int r = 0; r < UopqBankRows; r++) begin
      entry_d[r] = '0;
      for (int w = 0; w < DecodeWriteWidth; w++) begin
        entry_d[r] = entry_d[r] | (slow_entry_i[w] & {$bits(uopq_entry_t) {slow_row_i[r][w]}});
      end
      for (int g = 0; g < UopqFastGroups; g++) begin
        entry_d[r] = entry_d[r] | (fast_lane[g] & {$bits(uopq_entry_t) {fast_row_i[r][g]}});
      end
      entry_write[r] = (slow_row_i[r] != '0) || (fast_row_i[r] != '0);
    end
  end

  // payload, no reset
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < UopqBankRows; r++) begin
      if (entry_write[r]) begin
        mem_q[r] <= entry_d[r];
      end
    end
  end

  // read select
  always_comb begin
    read_entry_o = '0;
    for (int r = 0; r < UopqBankRows; r++) begin
      read_entry_o = read_entry_o | (mem_q[r] & {$bits(uopq_entry_t) {read_row_i[r]}});
    end
  end

  `CU_ASSERT(ReadOneRow, $onehot(read_row_i))
  `CU_ASSERT(FastOneOffset, $onehot(fast_offset_i))

  // The sources of a row are merged without priority, so at most one may be
  // selected.
  for (genvar r = 0; r < UopqBankRows; r++) begin : g_row_check
    `CU_ASSERT_ONEHOT0(OneWriterPerRow, {slow_row_i[r], fast_row_i[r]})
  end

endmodule
