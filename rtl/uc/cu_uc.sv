`include "cu_assert.svh"

// Micro-op cache arrays and their arbitration. The tags of both windows of the next
// block to steer are read a cycle ahead and compared in the steer cycle. A head's
// hit lines are read in that cycle, and a block offered in its P2 cycle reads every
// way of both rows while its compare goes into F1's registers. Valid bits and the
// owning I-cache ways are flops, so a kill, fence.i or disable clears lines without
// an array access.
module cu_uc
  import cu_pkg::*;
  import cu_uc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic enable_i,

    // tag read for the block steered next cycle
    input logic                  lookup_valid_i,
    input logic [VaddrWidth-1:0] lookup_start_i,

    // steer stage
    input logic         steer_valid_i,
    input fetch_block_t steer_block_i,
    input logic         steer_fire_i,

    // compare fields of the block offered next cycle
    input logic                             steer_load_i,
    input steer_cmp_t                       steer_next_i,
    input logic                             p1_fire_i,
    input logic       [PageOffsetWidth-1:1] p1_offset_i,
    input trans_t                           p2_trans_i,
    input logic       [  BlockLenWidth-1:0] p2_len_i,

    output logic     tags_ready_o,
    output logic     hit_first_o,
    output logic     hit_full_o,
    input  logic     fast_valid_i,
    output logic     fast_ready_o,
    output logic     cancel_valid_o,
    output ftq_ptr_t cancel_ptr_o,

    // a P2 offer that the FTQ did not keep, and the ends P3 can choose
    input offer_cancel_t offer_cancel_i,
    input logic          p3_choice_valid_i,
    input end_choice_t   p3_choice_i,

    input logic       final_valid_i,
    input ftq_final_t final_i,
    input squash_t    squash_i,

    // placeholder allocation with the block's micro-ops
    output logic                           alloc_valid_o,
    input  logic                           alloc_ready_i,
    output uopq_alloc_t                    alloc_o,
    output uop_t        [MaxBlockUops-1:0] alloc_uops_o,
    input  ftq_ptr_t                       alloc_next_ptr_i,

    // end of an allocated block, for the slow path's entry parcel
    output logic                  end_valid_o,
    output logic [VaddrWidth-1:0] end_pc_o,
    output logic                  end_straddle_o,

    output logic            early_valid_o,
    output early_redirect_t early_o,

    // inclusion
    input logic         [1:0] kill_valid_i,
    input uc_kill_set_t       kill_set_i,
    input uc_kill_way_t       kill_way_i,
    input logic               fencei_i,

    // fill unit
    input  logic              fill_tag_req_valid_i,
    input  uc_index_t         fill_tag_req_i,
    output logic              fill_tag_req_ready_o,
    output logic              fill_tag_rsp_valid_o,
    output uc_tag_rsp_t       fill_tag_rsp_o,
    input  logic              fill_inv_valid_i,
    input  uc_inv_t           fill_inv_i,
    input  logic              fill_wr_valid_i,
    input  uc_fill_wr_t       fill_wr_i,
    output logic              fill_wr_ready_o,
    output uc_touch_t   [1:0] touch_o,

    output logic ev_block_o
);

  localparam int unsigned WaitWidth = 3;
  localparam int unsigned TagBits = $bits(uc_tag_t);
  localparam int unsigned DataBits = $bits(uc_line_t);

  // ---------------------------------------------------------------------------
  // Flop state of every line
  // ---------------------------------------------------------------------------
  logic     [UcBanks-1:0][UcRows-1:0][    UcWays-1:0]                     valid_q;
  logic     [UcBanks-1:0][UcRows-1:0][    UcWays-1:0]                     valid_d;
  logic     [UcBanks-1:0][UcRows-1:0][    UcWays-1:0][UcSetHighWidth-1:0] set_high_q;
  logic     [UcBanks-1:0][UcRows-1:0][    UcWays-1:0][IcacheWayWidth-1:0] owner_q;
  logic     [UcBanks-1:0][UcRows-1:0][    UcWays-1:0]                     next_valid_q;
  logic     [UcBanks-1:0][UcRows-1:0][    UcWays-1:0][IcacheWayWidth-1:0] next_way_q;

  // ---------------------------------------------------------------------------
  // Array ports
  // ---------------------------------------------------------------------------
  logic     [UcBanks-1:0][UcWays-1:0]                                     tag_req;
  logic     [UcBanks-1:0][UcWays-1:0]                                     tag_we;
  logic     [UcBanks-1:0][UcWays-1:0][UcRowWidth-1:0]                     tag_addr;
  uc_tag_t  [UcBanks-1:0][UcWays-1:0]                                     tag_rdata;
  logic     [UcBanks-1:0][UcWays-1:0]                                     data_req;
  logic     [UcBanks-1:0][UcWays-1:0]                                     data_we;
  logic     [UcBanks-1:0][UcWays-1:0][UcRowWidth-1:0]                     data_addr;
  uc_line_t [UcBanks-1:0][UcWays-1:0]                                     data_rdata;

  for (genvar b = 0; b < UcBanks; b++) begin : g_bank
    for (genvar w = 0; w < UcWays; w++) begin : g_way
      cu_ram_1p #(
          .Depth(UcRows),
          .Width(TagBits)
      ) u_tag (
          .clk_i  (clk_i),
          .req_i  (tag_req[b][w]),
          .we_i   (tag_we[b][w]),
          .addr_i (tag_addr[b][w]),
          .wdata_i(fill_wr_i.tag),
          .rdata_o(tag_rdata[b][w])
      );

      cu_ram_1p #(
          .Depth(UcRows),
          .Width(DataBits)
      ) u_data (
          .clk_i  (clk_i),
          .req_i  (data_req[b][w]),
          .we_i   (data_we[b][w]),
          .addr_i (data_addr[b][w]),
          .wdata_i(fill_wr_i.line),
          .rdata_o(data_rdata[b][w])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  logic                                 lookup_read;
  logic                                 fill_tag_grant;
  logic                                 fill_wr_grant;
  logic                                 fast_fire;
  logic                                 read_hold;
  logic                                 read_ready;
  logic [  UcBanks-1:0][UcRowWidth-1:0] lookup_row;
  logic [  UcBanks-1:0]                 lookup_held;
  logic [  UcBanks-1:0]                 capture;
  logic [  UcBanks-1:0]                 read_ok_q;
  logic [  UcBanks-1:0][UcRowWidth-1:0] read_row_q;
  logic [  UcBanks-1:0]                 hold_ok_q;
  logic [  UcBanks-1:0][UcRowWidth-1:0] hold_row_q;
  logic [WaitWidth-1:0]                 tag_wait_q;
  logic [WaitWidth-1:0]                 wr_wait_q;
  logic                                 tag_steal;
  logic                                 steal_due;
  logic                                 wr_steal;
  logic                                 wr_blocked;
  logic                                 bank_busy;
  logic [          1:0]                 redirect_q;
  logic                                 quiet;

  // The two cycles after a back-end redirect's squash are the tag read and the
  // line read of the redirected block, whose latency has no cycle to spare. The
  // fill unit gets no array access in them, not even by waiting.
  assign quiet = |redirect_q;

  // A fill that has waited WaitWidth'max cycles takes the arrays; the lookup in
  // that cycle is lost and its block waits a cycle in the steer stage.
  assign tag_steal = fill_tag_req_valid_i && (&tag_wait_q) && !quiet;
  assign steal_due = (&wr_wait_q) && !quiet;
  assign wr_steal = fill_wr_valid_i && steal_due && !read_hold;
  // A row already in a bank's output register or hold copy is not read again,
  // which leaves the tags to the fill unit while the steer stage waits.
  assign lookup_read = lookup_valid_i && enable_i && !tag_steal && !wr_steal &&
      (quiet || !(&lookup_held));

  assign fill_tag_grant = fill_tag_req_valid_i && !lookup_read && !wr_steal && !quiet;
  assign wr_blocked = lookup_read || read_hold || fill_tag_grant || (bank_busy && !wr_steal);
  assign fill_wr_grant = fill_wr_valid_i && enable_i && !wr_blocked && !quiet;
  assign fill_tag_req_ready_o = fill_tag_grant;
  assign fill_wr_ready_o = fill_wr_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wait_q <= '0;
      wr_wait_q  <= '0;
      redirect_q <= '0;
    end else begin
      redirect_q <= {redirect_q[0], squash_i.valid && squash_i.all};
      if (!fill_tag_req_valid_i || fill_tag_grant) begin
        tag_wait_q <= '0;
      end else if (!(&tag_wait_q)) begin
        tag_wait_q <= tag_wait_q + 1'b1;
      end
      if (!fill_wr_valid_i || fill_wr_grant) begin
        wr_wait_q <= '0;
      end else if (!(&wr_wait_q)) begin
        wr_wait_q <= wr_wait_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tag read for the next block
  // ---------------------------------------------------------------------------
  logic                  fill_rsp_q;
  logic                  fill_rsp_bank_q;
  logic [UcRowWidth-1:0] fill_rsp_row_q;

  function automatic logic [UcBanks-1:0][UcRowWidth-1:0] bank_rows(
      logic [PageOffsetWidth-1:1] offset);
    logic [UcBanks-1:0][UcRowWidth-1:0] rows;
    logic [UcRowWidth-1:0] row;
    row = offset[UcTagLow-1:UcIndexLow+1];
    rows[1] = row;
    rows[0] = offset[UcIndexLow] ? row + 1'b1 : row;
    return rows;
  endfunction

  // Whether a start's row in a bank is a stored row. The bank 0 row of an odd
  // window is one higher, so the stored row is decremented instead, which
  // keeps the adder off the start's path into tags_ready_o and lookup_read.
  function automatic logic is_row(logic [PageOffsetWidth-1:1] offset, int unsigned bank,
                                  logic [UcRowWidth-1:0] stored);
    logic [UcRowWidth-1:0] row;
    row = offset[UcTagLow-1:UcIndexLow+1];
    if (bank == 0) begin
      return offset[UcIndexLow] ? (row == stored - 1'b1) : (row == stored);
    end
    return row == stored;
  endfunction

  // only the page offset picks the rows
  logic unused_lookup;
  assign unused_lookup = ^{lookup_start_i[VaddrWidth-1:PageOffsetWidth], lookup_start_i[0]};

  assign lookup_row = bank_rows(lookup_start_i[PageOffsetWidth-1:1]);

  // A hold copy that captures another row in this cycle no longer counts. If
  // it did, a loop of two blocks whose rows alternate would find each block's
  // rows "held" by the copy that the other block is just replacing, and every
  // block would wait a cycle. A capture only ever takes the read row, which is
  // checked on its own.
  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      lookup_held[b] = (read_ok_q[b] && is_row(lookup_start_i[PageOffsetWidth-1:1], b, read_row_q[b]
                        )) || (!capture[b] && hold_ok_q[b] &&
                               is_row(lookup_start_i[PageOffsetWidth-1:1], b, hold_row_q[b]));
    end
  end

  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      for (int w = 0; w < UcWays; w++) begin
        logic write_here;
        write_here = fill_wr_grant && (fill_wr_i.index.bank == 1'(b)) &&
            (fill_wr_i.way == UcWayWidth'(w));
        tag_req[b][w] = lookup_read || write_here ||
            (fill_tag_grant && (fill_tag_req_i.bank == 1'(b)));
        tag_we[b][w] = write_here;
        if (write_here) begin
          tag_addr[b][w] = fill_wr_i.index.row;
        end else if (lookup_read) begin
          tag_addr[b][w] = lookup_row[b];
        end else begin
          tag_addr[b][w] = fill_tag_req_i.row;
        end
      end
    end
  end

  // The read data of a bank stays usable for lookups until a fill reads or writes
  // that bank's tags.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ok_q       <= '0;
      read_row_q      <= '0;
      fill_rsp_q      <= 1'b0;
      fill_rsp_bank_q <= 1'b0;
      fill_rsp_row_q  <= '0;
    end else begin
      for (int b = 0; b < UcBanks; b++) begin
        if (lookup_read) begin
          read_ok_q[b]  <= 1'b1;
          read_row_q[b] <= lookup_row[b];
        end else if ((fill_tag_grant && (fill_tag_req_i.bank == 1'(b))) ||
                     (fill_wr_grant && (fill_wr_i.index.bank == 1'(b)))) begin
          read_ok_q[b] <= 1'b0;
        end
      end
      fill_rsp_q <= fill_tag_grant;
      if (fill_tag_grant) begin
        fill_rsp_bank_q <= fill_tag_req_i.bank;
        fill_rsp_row_q  <= fill_tag_req_i.row;
      end
    end
  end

  assign fill_tag_rsp_valid_o = fill_rsp_q;
  always_comb begin
    for (int w = 0; w < UcWays; w++) begin
      fill_tag_rsp_o.tags[w]  = tag_rdata[fill_rsp_bank_q][w];
      fill_tag_rsp_o.valid[w] = valid_q[fill_rsp_bank_q][fill_rsp_row_q][w];
    end
  end

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------
  logic    [UcBanks-1:0][UcRowWidth-1:0] row_valid_sel;
  logic    [UcBanks-1:0][UcRowWidth-1:0] row_data;
  logic    [UcBanks-1:0][    UcWays-1:0] row_valid;
  logic                                  parity;
  logic                                  p2_offer;
  logic                                  blocked_fault;
  logic    [UcBanks-1:0]                 read_match;
  logic    [UcBanks-1:0]                 hold_match;
  logic    [UcBanks-1:0][    UcWays-1:0] bank_hit;
  logic    [        1:0][    UcWays-1:0] hit_way;
  logic                                  rows_ok;
  logic                                  lookup_tags_ready;
  uc_hit_t                               lookup_hit;
  uc_hit_t                               hit;
  logic    [UcBanks-1:0][    UcWays-1:0] row_lost;
  logic                                  p2_stale_write;
  logic                                  p2_stale_kill;

  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      row_valid[b] = valid_q[b][row_valid_sel[b]];
    end
  end

  cu_uc_lookup u_lookup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .steer_valid_i  (steer_valid_i),
      .steer_block_i  (steer_block_i),
      .steer_fire_i   (steer_fire_i),
      .steer_load_i   (steer_load_i),
      .steer_next_i   (steer_next_i),
      .p1_fire_i      (p1_fire_i),
      .p1_offset_i    (p1_offset_i),
      .p2_trans_i     (p2_trans_i),
      .p2_len_i       (p2_len_i),
      .final_valid_i  (final_valid_i),
      .final_i        (final_i),
      .squash_i       (squash_i),
      .tag_rdata_i    (tag_rdata),
      .row_valid_i    (row_valid),
      .read_ok_i      (read_ok_q),
      .read_row_i     (read_row_q),
      .fill_wr_grant_i(fill_wr_grant),
      .fill_wr_index_i(fill_wr_i.index),
      .row_valid_sel_o(row_valid_sel),
      .row_data_o     (row_data),
      .parity_o       (parity),
      .p2_offer_o     (p2_offer),
      .blocked_fault_o(blocked_fault),
      .read_match_o   (read_match),
      .hold_match_o   (hold_match),
      .capture_o      (capture),
      .hold_ok_o      (hold_ok_q),
      .hold_row_o     (hold_row_q),
      .rows_ok_o      (rows_ok),
      .tags_ready_o   (lookup_tags_ready),
      .hit_first_o    (hit_first_o),
      .hit_full_o     (hit_full_o),
      .bank_hit_o     (bank_hit),
      .window_hit_o   (hit_way),
      .hit_o          (lookup_hit)
  );

  // A head is held in a cycle where a write at its wait limit may take the
  // arrays, so it is never read under a write. A P2 block is not held, and the
  // write marks its compare stale instead.
  assign tags_ready_o = lookup_tags_ready &&
      !(steer_valid_i && !p2_offer && enable_i && !blocked_fault && steal_due);

  // Stale compare. A P2 block's data read starts with its compare, so a fill
  // write to either bank, or a hit way that loses its valid bit, in that cycle
  // leaves F1 lines that may not match the tags. Earlier changes are in the
  // valid bits and the held tags already.
  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      row_lost[b] = bank_hit[b] & ~valid_d[b][row_valid_sel[b]];
    end
  end

  assign p2_stale_write = fill_wr_grant;
  assign p2_stale_kill  = |row_lost;

  always_comb begin
    hit = lookup_hit;
    hit.stale = p2_offer && (p2_stale_write || p2_stale_kill || fencei_i);
  end

  // Data read. A head reads its hit ways whenever F1 could take it, and a P2
  // block reads every way of both rows. Neither waits for the FTQ's path
  // choice, which keeps the steer handshake out of the array enables and the
  // fill unit's grant. A line write waits while the offered block reads its bank.
  assign fast_ready_o = read_ready;
  assign fast_fire = fast_valid_i && fast_ready_o;
  assign bank_busy = steer_valid_i && read_ready &&
      (p2_offer || (!blocked_fault && (|bank_hit[fill_wr_i.index.bank])));

  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      for (int w = 0; w < UcWays; w++) begin
        logic write_here;
        logic read_here;
        write_here = fill_wr_grant && (fill_wr_i.index.bank == 1'(b)) &&
            (fill_wr_i.way == UcWayWidth'(w));
        read_here = steer_valid_i && fast_ready_o &&
            (p2_offer ? enable_i : (!blocked_fault && bank_hit[b][w]));
        data_req[b][w] = read_here || write_here;
        data_we[b][w] = write_here;
        data_addr[b][w] = write_here ? fill_wr_i.index.row : row_data[b];
      end
    end
  end

  // Replacement touches go out a cycle after the dispatch, which keeps the
  // steer handshake out of the fill unit's age flops. A late touch only
  // changes which other way is least recently used. A P2 block that F1 drops
  // or the FTQ cancels touches nothing. Its stale flag is registered on its
  // own and applied after the touch register, because a kill reaches it late
  // through the instruction cache's invalidation port.
  uc_touch_t [1:0] touch_d;
  uc_touch_t [1:0] touch_q;
  ftq_ptr_t        touch_ptr_q;
  logic            touch_stale_q;
  logic            touch_cancelled;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      touch_d[i].valid = fast_fire && (|hit_way[i]) && !(p2_offer && (!hit.first || hit.fault));
      touch_d[i].index.bank = parity ^ 1'(i);
      touch_d[i].index.row = row_data[parity^1'(i)];
      touch_d[i].ways = hit_way[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_q       <= '0;
      touch_ptr_q   <= '0;
      touch_stale_q <= 1'b0;
    end else begin
      touch_q       <= touch_d;
      touch_ptr_q   <= steer_block_i.ptr;
      touch_stale_q <= hit.stale;
    end
  end

  assign touch_cancelled = offer_cancel_i.valid && (offer_cancel_i.ptr == touch_ptr_q);
  always_comb begin
    touch_o = touch_q;
    for (int i = 0; i < 2; i++) begin
      touch_o[i].valid = touch_q[i].valid && !touch_cancelled && !touch_stale_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Read stages
  // ---------------------------------------------------------------------------
  cu_uc_read u_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .steer_valid_i    (steer_valid_i),
      .fire_i           (fast_fire),
      .block_i          (steer_block_i),
      .hit_i            (hit),
      .rows_ok_i        (rows_ok),
      .ready_o          (read_ready),
      .hold_o           (read_hold),
      .cancel_valid_o   (cancel_valid_o),
      .cancel_ptr_o     (cancel_ptr_o),
      .offer_cancel_i   (offer_cancel_i),
      .write_i          (fill_wr_grant),
      .bank_data_i      (data_rdata),
      .p3_choice_valid_i(p3_choice_valid_i),
      .p3_choice_i      (p3_choice_i),
      .final_valid_i    (final_valid_i),
      .final_i          (final_i),
      .squash_i         (squash_i),
      .alloc_valid_o    (alloc_valid_o),
      .alloc_ready_i    (alloc_ready_i),
      .alloc_o          (alloc_o),
      .alloc_uops_o     (alloc_uops_o),
      .alloc_next_ptr_i (alloc_next_ptr_i),
      .end_valid_o      (end_valid_o),
      .end_pc_o         (end_pc_o),
      .end_straddle_o   (end_straddle_o),
      .early_valid_o    (early_valid_o),
      .early_o          (early_o),
      .ev_block_o       (ev_block_o)
  );

  // ---------------------------------------------------------------------------
  // Valid bits and owners
  // ---------------------------------------------------------------------------
  logic [1:0][IcacheSetWidth-1:0] kill_prev_set;
  assign kill_prev_set[0] = kill_set_i[0] - 1'b1;
  assign kill_prev_set[1] = kill_set_i[1] - 1'b1;

  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      for (int r = 0; r < UcRows; r++) begin
        for (int w = 0; w < UcWays; w++) begin
          logic                      write_here;
          logic [UcSetHighWidth-1:0] set_high;
          logic [IcacheWayWidth-1:0] owner;
          logic                      next_valid;
          logic [IcacheWayWidth-1:0] next_way;
          logic                      killed;
          write_here = fill_wr_grant && (fill_wr_i.index.bank == 1'(b)) &&
              (fill_wr_i.index.row == UcRowWidth'(r)) && (fill_wr_i.way == UcWayWidth'(w));
          set_high = write_here ? fill_wr_i.tag.ptag[UcSetHighWidth-1:0] : set_high_q[b][r][w];
          owner = write_here ? fill_wr_i.owner_way : owner_q[b][r][w];
          next_valid = write_here ? fill_wr_i.next_valid : next_valid_q[b][r][w];
          next_way = write_here ? fill_wr_i.next_way : next_way_q[b][r][w];

          // Both windows of a killed line, and a high window whose last
          // instruction straddles into it
          killed = 1'b0;
          for (int k = 0; k < 2; k++) begin
            if (kill_valid_i[k] && (
                ((kill_set_i[k][UcRowWidth-1:0] == UcRowWidth'(r)) &&
                 (set_high == kill_set_i[k][IcacheSetWidth-1:UcRowWidth]) &&
                 (owner == kill_way_i[k])) ||
                ((b == 1) && (kill_prev_set[k][UcRowWidth-1:0] == UcRowWidth'(r)) &&
                 (set_high == kill_prev_set[k][IcacheSetWidth-1:UcRowWidth]) && next_valid &&
                 (next_way == kill_way_i[k])))) begin
              killed = 1'b1;
            end
          end

          valid_d[b][r][w] = valid_q[b][r][w];
          if (fill_inv_valid_i && (fill_inv_i.index.bank == 1'(b)) &&
              (fill_inv_i.index.row == UcRowWidth'(r)) && fill_inv_i.ways[w]) begin
            valid_d[b][r][w] = 1'b0;
          end
          if (write_here) begin
            valid_d[b][r][w] = 1'b1;
          end
          if (killed || fencei_i || !enable_i) begin
            valid_d[b][r][w] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // owners are only read under their valid bit
  always_ff @(posedge clk_i) begin
    if (fill_wr_grant) begin
      set_high_q[fill_wr_i.index.bank][fill_wr_i.index.row][fill_wr_i.way] <=
          fill_wr_i.tag.ptag[UcSetHighWidth-1:0];
      owner_q[fill_wr_i.index.bank][fill_wr_i.index.row][fill_wr_i.way] <= fill_wr_i.owner_way;
      next_valid_q[fill_wr_i.index.bank][fill_wr_i.index.row][fill_wr_i.way] <=
          fill_wr_i.next_valid;
      next_way_q[fill_wr_i.index.bank][fill_wr_i.index.row][fill_wr_i.way] <= fill_wr_i.next_way;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CU_ASSERT_KNOWN(FastReadyKnown, fast_ready_o)
  `CU_ASSERT_KNOWN(TagGrantKnown, fill_tag_req_ready_o)
  `CU_ASSERT_KNOWN(WriteGrantKnown, fill_wr_ready_o)
  `CU_ASSERT(FastOnlyOnHit, fast_fire && !p2_offer |-> hit_first_o)
  `CU_ASSERT(NoFastFault, fast_fire && !p2_offer |-> !blocked_fault)
  `CU_ASSERT(GrantsExclusive, !(fill_wr_grant && (fill_tag_grant || lookup_read)))
  `CU_ASSERT(WriteOffReadBank,
             (fill_wr_grant && fast_fire && !p2_offer) |-> !(|bank_hit[fill_wr_i.index.bank]))
  `CU_ASSERT(HeadNotUnderWrite, (fast_fire && !p2_offer) |-> !fill_wr_grant || !wr_steal)
  `CU_ASSERT(P2OnlyStealWrites,
             (fill_wr_grant && steer_valid_i && p2_offer && read_ready) |-> wr_steal)
  `CU_ASSERT(
      WriteIntoFreeWay,
      fill_wr_grant && !(fill_inv_valid_i && (fill_inv_i.index == fill_wr_i.index) && fill_inv_i.ways[fill_wr_i.way]) |-> !valid_q[fill_wr_i.index.bank][fill_wr_i.index.row][fill_wr_i.way])
  // A fill request may be withdrawn (its window was killed or flushed), and the
  // data of unused line slots may change while a write waits.
  `CU_ASSERT(FillTagReqStable,
             (fill_tag_req_valid_i && !fill_tag_req_ready_o) |=> (!fill_tag_req_valid_i || $stable
             (fill_tag_req_i)))
  `CU_ASSERT(FillWriteStable,
             (fill_wr_valid_i && !fill_wr_ready_o) |=> (!fill_wr_valid_i || ($stable
             (fill_wr_i.index) && $stable(fill_wr_i.way) && $stable(fill_wr_i.tag))))
  `CU_ASSERT(FenceClears, fencei_i |=> (valid_q == '0))
  `CU_ASSERT(DisabledEmpty, !enable_i |=> (valid_q == '0))

`ifndef CU_SYNTHESIS
  // Ways whose tags, as the read register or the hold copy has them, still
  // describe the line: no fill write and no kill of the way since the tag read.
  // A P2 block reads every way of its rows, and F1 uses only the hit ways, so
  // only those are checked. A write or loss of a hit way in the read cycle
  // itself must have marked the P2 block's compare stale.
  logic [UcBanks-1:0][UcWays-1:0] read_fresh_q;
  logic [UcBanks-1:0][UcWays-1:0] hold_fresh_q;
  logic [UcBanks-1:0][UcWays-1:0] read_changed;
  logic [UcBanks-1:0][UcWays-1:0] hold_changed;
  logic [UcBanks-1:0][UcWays-1:0] lookup_changed;

  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      for (int w = 0; w < UcWays; w++) begin
        logic written;
        written = fill_wr_grant && (fill_wr_i.index.bank == 1'(b)) &&
            (fill_wr_i.way == UcWayWidth'(w));
        read_changed[b][w] = (written && (fill_wr_i.index.row == read_row_q[b])) ||
            (valid_q[b][read_row_q[b]][w] && !valid_d[b][read_row_q[b]][w]);
        hold_changed[b][w] = (written && (fill_wr_i.index.row == hold_row_q[b])) ||
            (valid_q[b][hold_row_q[b]][w] && !valid_d[b][hold_row_q[b]][w]);
        lookup_changed[b][w] = (written && (fill_wr_i.index.row == lookup_row[b])) ||
            (valid_q[b][lookup_row[b]][w] && !valid_d[b][lookup_row[b]][w]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_fresh_q <= '0;
      hold_fresh_q <= '0;
    end else begin
      for (int b = 0; b < UcBanks; b++) begin
        if (lookup_read) begin
          read_fresh_q[b] <= ~lookup_changed[b];
        end else begin
          read_fresh_q[b] <= read_fresh_q[b] & ~read_changed[b];
        end
        if (capture[b]) begin
          hold_fresh_q[b] <= read_fresh_q[b] & ~read_changed[b];
        end else begin
          hold_fresh_q[b] <= hold_fresh_q[b] & ~hold_changed[b];
        end
      end
    end
  end

  for (genvar b = 0; b < UcBanks; b++) begin : g_fresh_check
    for (genvar w = 0; w < UcWays; w++) begin : g_way
      `CU_ASSERT(ReadSinceTags,
                 (data_req[b][w] && !data_we[b][w] && bank_hit[b][w]) |->
                 (read_match[b] ? read_fresh_q[b][w] : (hold_match[b] && hold_fresh_q[b][w])))
      `CU_ASSERT(P2ReadUnchanged,
                 (steer_valid_i && p2_offer && fast_ready_o && bank_hit[b][w] && !hit.stale) |->
                 (data_req[b][w] && !data_we[b][w] && !row_lost[b][w]))
    end
  end
`endif

  // A kill names an I-cache set, whose bits above the row must be kept per line.
  if (UcRowWidth >= IcacheSetWidth) begin : g_rows_check
    $error("cu_uc: the rows must not cover the whole I-cache set");
  end

  `CU_COVER(CoverHitFull, fast_fire && hit_full_o)
  `CU_COVER(
      P2StaleFill,
      fast_fire && p2_offer && hit.first && p2_stale_write && ((fill_wr_i.index.row == row_data[fill_wr_i.index.bank])))
  `CU_COVER(P2StaleWaitLimit, fast_fire && p2_offer && hit.first && p2_stale_write && wr_steal)
  `CU_COVER(P2StaleKill, fast_fire && p2_offer && hit.first && p2_stale_kill && !fencei_i)
  `CU_COVER(P2StaleFencei, steer_valid_i && p2_offer && fast_ready_o && hit.first && fencei_i)
  `CU_COVER(CoverHoldHit, fast_fire && (|(hold_match & ~read_match)))
  `CU_COVER(CoverHoldReadyWithFill,
            steer_valid_i && tags_ready_o && fill_tag_grant && (|(hold_match & ~read_match)))
  `CU_COVER(
      CoverHoldWritten,
      fill_wr_grant && hold_ok_q[fill_wr_i.index.bank] && (hold_row_q[fill_wr_i.index.bank] == fill_wr_i.index.row))
  `CU_COVER(CoverTagSteal, tag_steal)
  `CU_COVER(CoverWriteSteal, wr_steal && fill_wr_grant)
  `CU_COVER(CoverKill, (|kill_valid_i) && (valid_q != valid_d))
  `CU_COVER(CoverTwoKills, &kill_valid_i)

endmodule
