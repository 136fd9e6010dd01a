`include "cu_assert.svh"

// One tagged TAGE table. The tag and the two slot counters of each entry sit
// in a one-port RAM that is read when P1 fires and captured at P2, as the
// bimodal word is. The valid bit and useful counter of each entry are flops,
// so reset empties the table, aging halves every useful counter in one cycle
// and a training write of the useful counter alone needs no RAM cycle. Those
// flops take a state change one cycle after its port, and a read in that
// cycle sees the change through a bypass, so the port behaves as if the
// change had landed at once.
module cu_tage_table
  import cu_pkg::*;
  import cu_tage_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    rd_req_i,
    input logic                    rd_fire_i,
    input logic [TageIdxWidth-1:0] rd_idx_i,

    output tage_entry_t                       p2_entry_o,
    output logic                              p2_valid_o,
    output logic        [TageUsefulWidth-1:0] p2_useful_o,

    input logic                                 wr_ram_i,
    input tage_state_op_e                       wr_state_op_i,
    input logic           [   TageIdxWidth-1:0] wr_idx_i,
    input tage_entry_t                          wr_entry_i,
    input logic           [TageUsefulWidth-1:0] wr_useful_i,
    input logic                                 age_i
);

  localparam int unsigned EntryWidth = $bits(tage_entry_t);

  // Tag and counter RAM
  logic                    ram_req;
  logic [TageIdxWidth-1:0] ram_addr;
  logic [  EntryWidth-1:0] ram_rdata;

  assign ram_req  = rd_req_i || wr_ram_i;
  assign ram_addr = wr_ram_i ? wr_idx_i : rd_idx_i;

  cu_ram_1p #(
      .Depth(TageTableEntries),
      .Width(EntryWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (wr_ram_i),
      .addr_i (ram_addr),
      .wdata_i(wr_entry_i),
      .rdata_o(ram_rdata)
  );

  // P2 capture
  logic        read_q;
  tage_entry_t hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      hold_q <= '0;
    end else begin
      read_q <= rd_fire_i && !wr_ram_i;
      if (read_q) begin
        hold_q <= tage_entry_t'(ram_rdata);
      end
    end
  end

  assign p2_entry_o = read_q ? tage_entry_t'(ram_rdata) : hold_q;

  // The training port arrives late from the update buffer and its index fans
  // out to every entry, so a state change is registered first and applied to
  // the entries in the next cycle.
  tage_state_op_e                       pend_op_q;
  logic           [   TageIdxWidth-1:0] pend_idx_q;
  logic           [TageUsefulWidth-1:0] pend_useful_q;
  logic                                 pend_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_op_q     <= StateKeep;
      pend_idx_q    <= '0;
      pend_useful_q <= '0;
      pend_age_q    <= 1'b0;
    end else begin
      pend_op_q     <= wr_state_op_i;
      pend_idx_q    <= wr_idx_i;
      pend_useful_q <= wr_useful_i;
      pend_age_q    <= age_i;
    end
  end

  // Valid bits and useful counters
  logic [TageTableEntries-1:0]                      valid_q;
  logic [TageTableEntries-1:0][TageUsefulWidth-1:0] useful_q;
  logic [ TageUsefulWidth-1:0]                      pend_useful_next;
  logic                                             p2_valid_q;
  logic [ TageUsefulWidth-1:0]                      p2_useful_q;

  // the entry written by the change keeps its written value over aging, and a
  // decrement starts from the value before halving
  always_comb begin
    pend_useful_next = useful_q[pend_idx_q];
    if (pend_age_q) begin
      pend_useful_next = useful_q[pend_idx_q] >> 1;
    end
    unique case (pend_op_q)
      StateWrite: pend_useful_next = pend_useful_q;
      StateDec: begin
        if (useful_q[pend_idx_q] != '0) begin
          pend_useful_next = useful_q[pend_idx_q] - 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      useful_q <= '0;
    end else begin
      if (pend_age_q) begin
        for (int unsigned i = 0; i < TageTableEntries; i++) begin
          useful_q[i] <= useful_q[i] >> 1;
        end
      end
      if (pend_op_q == StateWrite) begin
        valid_q[pend_idx_q] <= 1'b1;
      end
      if (pend_op_q != StateKeep) begin
        useful_q[pend_idx_q] <= pend_useful_next;
      end
    end
  end

  // Read with the pending change applied
  logic                       rd_pend_hit;
  logic                       rd_valid;
  logic [TageUsefulWidth-1:0] rd_useful;

  assign rd_pend_hit = (pend_op_q != StateKeep) && (pend_idx_q == rd_idx_i);

  always_comb begin
    rd_valid  = valid_q[rd_idx_i];
    rd_useful = pend_age_q ? useful_q[rd_idx_i] >> 1 : useful_q[rd_idx_i];
    if (rd_pend_hit) begin
      rd_valid  = rd_valid || (pend_op_q == StateWrite);
      rd_useful = pend_useful_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q  <= 1'b0;
      p2_useful_q <= '0;
    end else if (rd_fire_i) begin
      p2_valid_q  <= rd_valid;
      p2_useful_q <= rd_useful;
    end
  end

  assign p2_valid_o  = p2_valid_q;
  assign p2_useful_o = p2_useful_q;

  // Assertions
  `CU_ASSERT_KNOWN(RdFireKnown, rd_fire_i)
  `CU_ASSERT_KNOWN(WrRamKnown, wr_ram_i)
  `CU_ASSERT_KNOWN(StateOpKnown, wr_state_op_i)
  `CU_ASSERT(FireNeedsRequest, rd_fire_i |-> rd_req_i)
  `CU_ASSERT(NoFireDuringWrite, !(rd_fire_i && wr_ram_i))
  `CU_ASSERT(InvalidNotUseful, !p2_valid_q |-> (p2_useful_q == '0))
  `CU_ASSERT_KNOWN(PendOpKnown, pend_op_q)
  `CU_ASSERT(PendFollowsPort, ##1 (pend_op_q == $past(wr_state_op_i)) && (pend_age_q == $past
                              (age_i)))
  `CU_COVER(CoverAgeAndWrite, age_i && (wr_state_op_i != StateKeep))
  `CU_COVER(CoverReadBypass, rd_fire_i && rd_pend_hit)

endmodule
