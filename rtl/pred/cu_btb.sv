`include "cu_assert.svh"

// Main BTB: 1,024 sets of four ways, one one-port RAM per way so that training
// rewrites a single way without a mask. Valid bits sit in flops, because the
// RAMs come out of reset holding garbage and a sweep would delay the first
// fetch by a thousand cycles. The read issued in P1 returns in P2, where the
// tags are compared; the result is held in flops while P2 waits, since a
// training write in a stalled cycle leaves the RAM output unknown.
module cu_btb
  import cu_pkg::*;
  import cu_pred_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // P1 read
    input logic                   rd_req_i,
    input logic                   rd_fire_i,
    input logic [BtbSetWidth-1:0] rd_set_i,

    // P2 compare
    input  logic      [BtbTagWidth-1:0] cmp_tag_i,
    output logic                        hit_o,
    output logic      [BtbWayWidth-1:0] hit_way_o,
    output btb_data_t                   hit_data_o,

    // training write
    input logic                         wr_valid_i,
    input logic       [BtbSetWidth-1:0] wr_set_i,
    input logic       [BtbWayWidth-1:0] wr_way_i,
    input logic                         wr_entry_valid_i,
    input btb_entry_t                   wr_entry_i,

    // valid bits of one set, for the training victim choice
    input  logic [BtbSetWidth-1:0] vld_set_i,
    output logic [    BtbWays-1:0] vld_o
);

  localparam int unsigned EntryWidth = $bits(btb_entry_t);

  logic       [    BtbWays-1:0][BtbSets-1:0] valid_q;
  logic       [    BtbWays-1:0]              rd_valid_q;
  logic                                      fresh_q;
  logic       [BtbSetWidth-1:0]              rd_set_q;
  logic       [    BtbWays-1:0]              dup_clear;

  btb_entry_t [    BtbWays-1:0]              rdata;

  // way RAMs
  for (genvar way = 0; way < BtbWays; way++) begin : g_way
    logic                   ram_req;
    logic                   ram_we;
    logic [BtbSetWidth-1:0] ram_addr;
    logic [ EntryWidth-1:0] ram_rdata;

    assign ram_we   = wr_valid_i && (wr_way_i == BtbWayWidth'(way));
    assign ram_req  = ram_we || (rd_req_i && !wr_valid_i);
    assign ram_addr = ram_we ? wr_set_i : rd_set_i;

    cu_ram_1p #(
        .Depth(BtbSets),
        .Width(EntryWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(wr_entry_i),
        .rdata_o(ram_rdata)
    );

    assign rdata[way] = btb_entry_t'(ram_rdata);
  end

  // valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      rd_valid_q <= '0;
      rd_set_q   <= '0;
      fresh_q    <= 1'b0;
    end else begin
      for (int way = 0; way < BtbWays; way++) begin
        if (dup_clear[way]) begin
          valid_q[way][rd_set_q] <= 1'b0;
        end
      end
      if (wr_valid_i) begin
        valid_q[wr_way_i][wr_set_i] <= wr_entry_valid_i;
      end
      if (rd_fire_i) begin
        rd_set_q <= rd_set_i;
        for (int way = 0; way < BtbWays; way++) begin
          rd_valid_q[way] <= valid_q[way][rd_set_i];
        end
      end
      fresh_q <= rd_fire_i;
    end
  end

  always_comb begin
    for (int way = 0; way < BtbWays; way++) begin
      vld_o[way] = valid_q[way][vld_set_i];
    end
  end

  // tag compare, lowest way wins a duplicate
  logic [    BtbWays-1:0] cmp_match;
  logic                   cmp_hit;
  logic [BtbWayWidth-1:0] cmp_way;

  always_comb begin
    cmp_hit = 1'b0;
    cmp_way = '0;
    for (int way = BtbWays - 1; way >= 0; way--) begin
      cmp_match[way] = rd_valid_q[way] && (rdata[way].tag == cmp_tag_i);
      if (cmp_match[way]) begin
        cmp_hit = 1'b1;
        cmp_way = BtbWayWidth'(way);
      end
    end
  end

  // Training of blocks predicted before an allocation was written can allocate
  // the same start again. We drop the extra ways as soon as a lookup sees them,
  // so they do not push other blocks out of the set.
  always_comb begin
    dup_clear = '0;
    if (fresh_q) begin
      for (int way = 0; way < BtbWays; way++) begin
        dup_clear[way] = cmp_match[way] && (BtbWayWidth'(way) != cmp_way);
      end
    end
  end

  // hold the result while P2 waits
  logic                        held_hit_q;
  logic      [BtbWayWidth-1:0] held_way_q;
  btb_data_t                   held_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_hit_q <= 1'b0;
      held_way_q <= '0;
    end else if (fresh_q) begin
      held_hit_q <= cmp_hit;
      held_way_q <= cmp_way;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fresh_q && cmp_hit) begin
      held_data_q <= rdata[cmp_way].data;
    end
  end

  assign hit_o      = fresh_q ? cmp_hit : held_hit_q;
  assign hit_way_o  = fresh_q ? cmp_way : held_way_q;
  assign hit_data_o = fresh_q ? rdata[cmp_way].data : held_data_q;

  `CU_ASSERT(BtbFireReads, rd_fire_i |-> rd_req_i && !wr_valid_i)
  `CU_ASSERT_KNOWN(BtbWriteKnown, wr_valid_i)
  `CU_ASSERT_KNOWN(BtbHitKnown, hit_o)
  `CU_ASSERT(
      BtbWriteOrdered,
      wr_valid_i && wr_entry_valid_i && wr_entry_i.data.slots[1].valid |-> wr_entry_i.data.slots[0].valid && (wr_entry_i.data.slots[0].offset < wr_entry_i.data.slots[1].offset))
  `CU_ASSERT(
      BtbWriteLen,
      wr_valid_i && wr_entry_valid_i |-> (wr_entry_i.data.fall_len != '0) && (wr_entry_i.data.fall_len <= BlockLenWidth'(BlockParcels)))

endmodule
