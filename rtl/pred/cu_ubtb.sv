`include "cu_assert.svh"

// Micro-BTB: 32 fully associative entries in flops, tagged with the whole block
// start. A hit gives the block's range, slots and successor in the lookup
// cycle, which is what lets a loop of predicted blocks run without bubbles. We
// only write it from the final prediction when that prediction overrode the
// guess, and an override flushes the lookups behind it, so one start never
// lands in two entries.
module cu_ubtb
  import cu_pkg::*;
  import cu_pred_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        [UbtbTagWidth-1:0] lookup_pc_i,
    output logic                           hit_o,
    output logic        [UbtbIdxWidth-1:0] hit_idx_o,
    output block_pred_t                    hit_pred_o,

    input logic                           update_valid_i,
    input logic                           update_hit_i,
    input logic        [UbtbIdxWidth-1:0] update_idx_i,
    input logic        [UbtbTagWidth-1:0] update_pc_i,
    input logic                           update_keep_i,
    input block_pred_t                    update_pred_i
);

  logic        [ UbtbEntries-1:0]                   valid_q;
  logic        [ UbtbEntries-1:0][UbtbTagWidth-1:0] tag_q;
  block_pred_t [ UbtbEntries-1:0]                   pred_q;
  logic        [UbtbIdxWidth-1:0]                   victim_q;

  // lookup
  logic        [ UbtbEntries-1:0]                   match;

  always_comb begin
    hit_idx_o = '0;
    for (int i = 0; i < UbtbEntries; i++) begin
      match[i] = valid_q[i] && (tag_q[i] == lookup_pc_i);
    end
    for (int i = UbtbEntries - 1; i >= 0; i--) begin
      if (match[i]) begin
        hit_idx_o = UbtbIdxWidth'(i);
      end
    end
  end

  assign hit_o      = |match;
  assign hit_pred_o = pred_q[hit_idx_o];

  // victim: first free entry, else round robin
  logic                    free_found;
  logic [UbtbIdxWidth-1:0] free_idx;
  logic [UbtbIdxWidth-1:0] write_idx;

  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int i = UbtbEntries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_found = 1'b1;
        free_idx   = UbtbIdxWidth'(i);
      end
    end
  end

  assign write_idx = update_hit_i ? update_idx_i : (free_found ? free_idx : victim_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else if (update_valid_i) begin
      if (update_keep_i) begin
        valid_q[write_idx] <= 1'b1;
      end else if (update_hit_i) begin
        valid_q[update_idx_i] <= 1'b0;
      end
      if (update_keep_i && !update_hit_i && !free_found) begin
        victim_q <= victim_q + 1'b1;
      end
    end
  end

  // entry payload
  always_ff @(posedge clk_i) begin
    if (update_valid_i && update_keep_i) begin
      tag_q[write_idx]  <= update_pc_i;
      pred_q[write_idx] <= update_pred_i;
    end
  end

  `CU_ASSERT_ONEHOT0(UbtbOneMatch, match)
  `CU_ASSERT_KNOWN(UbtbUpdateKnown, update_valid_i)
  `CU_ASSERT(UbtbUpdateHitValid, update_valid_i && update_hit_i |-> valid_q[update_idx_i])

endmodule
