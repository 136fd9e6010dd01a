`include "cu_assert.svh"

// Indirect target table: 128 sets of four ways, one one-port RAM per way,
// indexed and tagged by the block start hashed with the path history. The read
// issued in P1 is compared in P2 and held while P2 waits, as in the BTB. Valid
// bits and the 2-bit confidence counters sit in flops, so training changes a
// counter without taking a RAM port and only a new target is written.
module cu_ind
  import cu_pkg::*;
  import cu_pred_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // P1 read
    input logic                   rd_req_i,
    input logic                   rd_fire_i,
    input logic [IndSetWidth-1:0] rd_set_i,

    // P2 compare
    input  logic [   IndTagWidth-1:0] cmp_tag_i,
    output logic                      hit_o,
    output logic [   IndWayWidth-1:0] hit_way_o,
    output logic                      hit_fall_o,
    output logic [IndTargetWidth-1:0] hit_target_o,

    // training check of a committed block; the counters change when it applies
    input  ind_chk_t                   chk_i,
    input  logic                       chk_apply_i,
    output logic                       chk_write_o,
    output logic     [IndWayWidth-1:0] chk_way_o,

    // target write from the update buffer
    input logic                         wr_valid_i,
    input logic       [IndSetWidth-1:0] wr_set_i,
    input logic       [IndWayWidth-1:0] wr_way_i,
    input ind_entry_t                   wr_entry_i
);

  localparam int unsigned EntryWidth = $bits(ind_entry_t);
  localparam logic [IndCtrWidth-1:0] CtrMax = '1;

  logic       [    IndWays-1:0][IndSets-1:0]                  valid_q;
  logic       [    IndWays-1:0][IndSets-1:0][IndCtrWidth-1:0] ctr_q;
  logic       [    IndWays-1:0]                               rd_valid_q;
  logic                                                       fresh_q;
  logic       [IndSetWidth-1:0]                               rd_set_q;
  logic       [    IndWays-1:0]                               dup_clear;

  ind_entry_t [    IndWays-1:0]                               rdata;

  // way RAMs
  for (genvar way = 0; way < IndWays; way++) begin : g_way
    logic                   ram_req;
    logic                   ram_we;
    logic [IndSetWidth-1:0] ram_addr;
    logic [ EntryWidth-1:0] ram_rdata;

    assign ram_we   = wr_valid_i && (wr_way_i == IndWayWidth'(way));
    assign ram_req  = ram_we || (rd_req_i && !wr_valid_i);
    assign ram_addr = ram_we ? wr_set_i : rd_set_i;

    cu_ram_1p #(
        .Depth(IndSets),
        .Width(EntryWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(wr_entry_i),
        .rdata_o(ram_rdata)
    );

    assign rdata[way] = ind_entry_t'(ram_rdata);
  end

  // tag compare, lowest way wins a duplicate
  logic [    IndWays-1:0] cmp_match;
  logic                   cmp_hit;
  logic [IndWayWidth-1:0] cmp_way;

  always_comb begin
    cmp_hit = 1'b0;
    cmp_way = '0;
    for (int way = IndWays - 1; way >= 0; way--) begin
      cmp_match[way] = rd_valid_q[way] && (rdata[way].tag == cmp_tag_i);
      if (cmp_match[way]) begin
        cmp_hit = 1'b1;
        cmp_way = IndWayWidth'(way);
      end
    end
  end

  // Two records trained before either write lands can allocate one path
  // twice. A lookup that sees both drops the extra way.
  always_comb begin
    dup_clear = '0;
    if (fresh_q) begin
      for (int way = 0; way < IndWays; way++) begin
        dup_clear[way] = cmp_match[way] && (IndWayWidth'(way) != cmp_way);
      end
    end
  end

  // hold the result while P2 waits
  logic                      held_hit_q;
  logic [   IndWayWidth-1:0] held_way_q;
  logic                      held_fall_q;
  logic [IndTargetWidth-1:0] held_target_q;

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
      held_fall_q   <= rdata[cmp_way].fall;
      held_target_q <= rdata[cmp_way].target;
    end
  end

  assign hit_o        = fresh_q ? cmp_hit : held_hit_q;
  assign hit_way_o    = fresh_q ? cmp_way : held_way_q;
  assign hit_fall_o   = fresh_q ? rdata[cmp_way].fall : held_fall_q;
  assign hit_target_o = fresh_q ? rdata[cmp_way].target : held_target_q;

  // ---------------------------------------------------------------------------
  // Training
  // ---------------------------------------------------------------------------
  logic [    IndWays-1:0]                  set_valid;
  logic [    IndWays-1:0][IndCtrWidth-1:0] set_ctr;
  logic [    IndWays-1:0][IndCtrWidth-1:0] new_ctr;
  logic                                    victim_found;
  logic [IndWayWidth-1:0]                  victim_way;

  always_comb begin
    for (int way = 0; way < IndWays; way++) begin
      set_valid[way] = valid_q[way][chk_i.set];
      set_ctr[way]   = ctr_q[way][chk_i.set];
    end
  end

  // victim: the lowest free way nobody claimed, else the lowest unclaimed way
  // whose counter has run down to zero
  always_comb begin
    victim_found = 1'b0;
    victim_way   = '0;
    for (int way = IndWays - 1; way >= 0; way--) begin
      if (!chk_i.claimed[way] && set_valid[way] && (set_ctr[way] == '0)) begin
        victim_found = 1'b1;
        victim_way   = IndWayWidth'(way);
      end
    end
    for (int way = IndWays - 1; way >= 0; way--) begin
      if (!chk_i.claimed[way] && !set_valid[way]) begin
        victim_found = 1'b1;
        victim_way   = IndWayWidth'(way);
      end
    end
  end

  // A hit that was right gains confidence and one that was wrong loses it,
  // and is replaced once it has none. A wrong miss takes a victim, or ages
  // every way of the set when none is free.
  always_comb begin
    new_ctr     = set_ctr;
    chk_write_o = 1'b0;
    chk_way_o   = victim_way;
    if (chk_i.valid && chk_i.hit) begin
      chk_way_o = chk_i.way;
      if (chk_i.correct) begin
        if (set_ctr[chk_i.way] != CtrMax) begin
          new_ctr[chk_i.way] = set_ctr[chk_i.way] + 1'b1;
        end
      end else if (set_ctr[chk_i.way] != '0) begin
        new_ctr[chk_i.way] = set_ctr[chk_i.way] - 1'b1;
      end else begin
        chk_write_o = 1'b1;
      end
    end else if (chk_i.valid && !chk_i.correct) begin
      if (victim_found) begin
        chk_write_o = 1'b1;
      end else begin
        for (int way = 0; way < IndWays; way++) begin
          if (set_ctr[way] != '0) begin
            new_ctr[way] = set_ctr[way] - 1'b1;
          end
        end
      end
    end
  end

  // A write installs a fresh entry with no confidence, and wins over a counter
  // change of the same way in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      ctr_q      <= '0;
      rd_valid_q <= '0;
      rd_set_q   <= '0;
      fresh_q    <= 1'b0;
    end else begin
      if (chk_apply_i && chk_i.valid) begin
        for (int way = 0; way < IndWays; way++) begin
          if (new_ctr[way] != set_ctr[way]) begin
            ctr_q[way][chk_i.set] <= new_ctr[way];
          end
        end
      end
      for (int way = 0; way < IndWays; way++) begin
        if (dup_clear[way]) begin
          valid_q[way][rd_set_q] <= 1'b0;
        end
      end
      if (wr_valid_i) begin
        valid_q[wr_way_i][wr_set_i] <= 1'b1;
        ctr_q[wr_way_i][wr_set_i]   <= '0;
      end
      if (rd_fire_i) begin
        rd_set_q <= rd_set_i;
        for (int way = 0; way < IndWays; way++) begin
          rd_valid_q[way] <= valid_q[way][rd_set_i];
        end
      end
      fresh_q <= rd_fire_i;
    end
  end

  `CU_ASSERT(IndFireReads, rd_fire_i |-> rd_req_i && !wr_valid_i)
  `CU_ASSERT_KNOWN(IndWriteKnown, wr_valid_i)
  `CU_ASSERT_KNOWN(IndHitKnown, hit_o)
  `CU_ASSERT_KNOWN(IndChkKnown, chk_i.valid)
  `CU_ASSERT(IndWriteUnclaimed, chk_write_o && !chk_i.hit |-> !chk_i.claimed[chk_way_o])
  `CU_COVER(IndAge, chk_apply_i && chk_i.valid && !chk_i.correct && !chk_i.hit && !victim_found)
  `CU_COVER(IndReplace, chk_apply_i && chk_write_o && chk_i.hit)
  `CU_COVER(IndDuplicate, |dup_clear)

endmodule
