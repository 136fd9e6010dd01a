`include "cu_assert.svh"

// One tagged TAGE table. The tag and the two slot counters of each entry sit
// in a one-port RAM that is read when P1 fires and captured at P2, as the
// bimodal word is. The valid bit and useful counter of each entry are flops,
// so reset empties the table, aging halves every useful counter in one cycle
// and a training write of the useful counter alone needs no RAM cycle.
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

  // Valid bits and useful counters
  logic [TageTableEntries-1:0]                      valid_q;
  logic [TageTableEntries-1:0][TageUsefulWidth-1:0] useful_q;
  logic                                             p2_valid_q;
  logic [ TageUsefulWidth-1:0]                      p2_useful_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      useful_q <= '0;
    end else begin
      if (age_i) begin
        for (int unsigned i = 0; i < TageTableEntries; i++) begin
          useful_q[i] <= useful_q[i] >> 1;
        end
      end
      // the entry written by the record keeps its written value over aging
      unique case (wr_state_op_i)
        StateWrite: begin
          valid_q[wr_idx_i]  <= 1'b1;
          useful_q[wr_idx_i] <= wr_useful_i;
        end
        StateDec: begin
          if (useful_q[wr_idx_i] != '0) begin
            useful_q[wr_idx_i] <= useful_q[wr_idx_i] - 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q  <= 1'b0;
      p2_useful_q <= '0;
    end else if (rd_fire_i) begin
      p2_valid_q  <= valid_q[rd_idx_i];
      p2_useful_q <= useful_q[rd_idx_i];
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
  `CU_COVER(CoverAgeAndWrite, age_i && (wr_state_op_i != StateKeep))

endmodule
