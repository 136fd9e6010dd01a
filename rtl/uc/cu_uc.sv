`include "cu_assert.svh"

// Micro-op cache lookup and arrays. The tags of both windows of the next block to
// steer are read a cycle ahead, and in the steer cycle they are compared with our
// own copy of the offered block's start, range and translation, loaded at the edge
// that loads the FTQ's steer head. The hit lines are read in that cycle whenever F1
// can take the block. Valid bits and the owning I-cache ways are flops, so a kill,
// fence.i or disable clears lines without an array access.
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

    input logic       final_valid_i,
    input ftq_final_t final_i,
    input squash_t    squash_i,

    // placeholder allocation with the block's micro-ops
    output logic                           alloc_valid_o,
    input  logic                           alloc_ready_i,
    output uopq_alloc_t                    alloc_o,
    output uop_t        [MaxBlockUops-1:0] alloc_uops_o,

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

  localparam int unsigned SpanParcels = UcSpanParcels;
  localparam int unsigned LaneWidth = UcLaneWidth;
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
  assign wr_steal = fill_wr_valid_i && (&wr_wait_q) && !read_hold && !quiet;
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
  // Compare in the steer cycle
  // ---------------------------------------------------------------------------
  // Hit lines of one bank row, before they are put in window order
  typedef struct packed {
    logic [UcWays-1:0]                               hit;
    logic [UcWays-1:0]                               extra;
    logic [UcMaxWindowLines-1:0]                     slot_valid;
    logic [UcMaxWindowLines-1:0][UcWayWidth-1:0]     slot_way;
    logic [UcMaxWindowLines-1:0][UcParcelWidth-1:0]  slot_first;
    logic [UcMaxWindowLines-1:0][UcLineCntWidth-1:0] slot_count;
    logic [UcMaxWindowLines-1:0][UcWindowParcels:0]  slot_range;
    logic [UcWindowParcels:0]                        cover_mask;
    logic [UcWindowParcels-1:0]                      starts;
    logic [UcWindowParcels-1:0]                      cracks;
  } bank_view_t;

  logic       [    UcBanks-1:0][      UcRowWidth-1:0]                     need_row;
  logic       [            1:0][      PaddrWidth-1:0]                     window_paddr;
  logic       [            1:0]                                           window_ok;
  logic       [            1:0][          UcWays-1:0]                     hit_way;
  logic       [    UcBanks-1:0][          UcWays-1:0]                     bank_hit;
  logic       [            1:0][UcMaxWindowLines-1:0]                     slot_valid;
  logic       [            1:0][UcMaxWindowLines-1:0][    UcWayWidth-1:0] slot_way;
  logic       [            1:0][UcMaxWindowLines-1:0][ UcParcelWidth-1:0] slot_first;
  logic       [            1:0][UcMaxWindowLines-1:0][UcLineCntWidth-1:0] slot_count;
  logic       [            1:0][UcMaxWindowLines-1:0][     LaneWidth-1:0] slot_base;
  logic       [            1:0][          UcWays-1:0]                     extra_hit;
  logic       [    UcBanks-1:0]                                           read_match;
  logic       [    UcBanks-1:0]                                           hold_match;
  logic       [    UcBanks-1:0]                                           hold_ok_d;
  logic       [    UcBanks-1:0][      UcRowWidth-1:0]                     hold_row_d;
  uc_tag_t    [    UcBanks-1:0][          UcWays-1:0]                     hold_tags_q;
  bank_view_t [    UcBanks-1:0]                                           read_view;
  bank_view_t [    UcBanks-1:0]                                           hold_view;
  bank_view_t [    UcBanks-1:0]                                           view;
  logic       [  SpanParcels:0]                                           span_cover;
  logic       [SpanParcels-1:0]                                           starts;
  logic       [SpanParcels-1:0]                                           cracks;
  logic       [            1:0][   UcWindowParcels:0]                     window_cover;
  logic       [            1:0][ UcWindowParcels-1:0]                     window_starts;
  logic       [            1:0][ UcWindowParcels-1:0]                     window_cracks;
  logic       [            1:0][UcMaxWindowLines-1:0][ UcWindowParcels:0] slot_range;
  logic                                                                   blocked_fault;
  logic                                                                   entry_known_q;
  ftq_ptr_t                                                               prev_ptr_q;
  logic                                                                   prev_taken_q;
  logic                                                                   entry_ok;
  logic                                                                   start_here;
  logic                                                                   start_next;
  logic                                                                   entry_guess;
  logic                                                                   cover_plain;
  logic                                                                   cover_entry;


  // Cached micro-ops that start before a parcel of the two-window span
  function automatic logic [LaneWidth-1:0] uops_before(logic [SpanParcels-1:0] start_mask,
                                                       logic [SpanParcels-1:0] crack_mask,
                                                       logic [SpanParcels:0] parcel);
    logic [LaneWidth-1:0] count;
    count = '0;
    for (int p = 0; p < SpanParcels; p++) begin
      if ((SpanParcels + 1)'(p) < parcel) begin
        count = count + LaneWidth'(start_mask[p]) + LaneWidth'(crack_mask[p]);
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Copy of the offered block
  // ---------------------------------------------------------------------------
  // The copy is loaded with the FTQ's head. A block offered in its P2 cycle takes
  // its start from p2_offset_q, which follows P2's start register, and its range
  // and translation from P2 in that cycle.
  logic                                       copy_queued_q;
  logic [PageOffsetWidth-1:1]                 copy_offset_q;
  logic [PageOffsetWidth-1:1]                 copy_offset_d;
  logic [        UcBanks-1:0][UcRowWidth-1:0] copy_rows_q;
  logic [  BlockLenWidth-1:0]                 copy_len_q;
  logic [       PpnWidth-1:0]                 copy_ppn0_q;
  logic                                       copy_crosses_q;
  logic [       PpnWidth-1:0]                 copy_ppn1_q;
  logic                                       copy_fault_q;
  logic [PageOffsetWidth-1:1]                 p2_offset_q;
  logic [PageOffsetWidth-1:1]                 offer_offset;
  logic [  BlockLenWidth-1:0]                 offer_len;
  logic [       PpnWidth-1:0]                 offer_ppn0;
  logic                                       offer_crosses;
  logic [       PpnWidth-1:0]                 offer_ppn1;
  logic                                       p2_fault;

  always_comb begin
    copy_offset_d = p1_fire_i ? p1_offset_i : p2_offset_q;
    if (steer_next_i.queued) begin
      copy_offset_d = steer_next_i.offset;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_queued_q <= 1'b0;
    end else if (steer_load_i) begin
      copy_queued_q <= steer_next_i.queued;
    end
  end

  // the copy is only read under steer_valid_i
  always_ff @(posedge clk_i) begin
    if (p1_fire_i) begin
      p2_offset_q <= p1_offset_i;
    end
    if (steer_load_i) begin
      copy_offset_q  <= copy_offset_d;
      copy_rows_q    <= bank_rows(copy_offset_d);
      copy_len_q     <= steer_next_i.len;
      copy_ppn0_q    <= steer_next_i.ppn0;
      copy_crosses_q <= steer_next_i.crosses;
      copy_ppn1_q    <= steer_next_i.ppn1;
      copy_fault_q   <= steer_next_i.fault;
    end
  end

  assign p2_fault = (p2_trans_i.fault0 != FaultNone) || (p2_trans_i.fault1 != FaultNone) ||
      p2_trans_i.pmp_deny0 || p2_trans_i.pmp_deny1;

  assign offer_offset = copy_offset_q;
  assign need_row = copy_rows_q;
  assign offer_len = copy_queued_q ? copy_len_q : p2_len_i;
  assign offer_ppn0 = copy_queued_q ? copy_ppn0_q : p2_trans_i.ppn0;
  assign offer_crosses = copy_queued_q ? copy_crosses_q : p2_trans_i.crosses;
  assign offer_ppn1 = copy_queued_q ? copy_ppn1_q : p2_trans_i.ppn1;
  assign blocked_fault = copy_queued_q ? copy_fault_q : p2_fault;

  // Physical windows of the block
  always_comb begin
    logic last_window;
    last_window = &offer_offset[PageOffsetWidth-1:UcIndexLow];
    window_paddr[0] = {offer_ppn0, offer_offset, 1'b0};
    window_ok[0] = 1'b1;
    if (last_window) begin
      window_paddr[1] = {offer_ppn1, {PageOffsetWidth{1'b0}}};
      window_ok[1] = offer_crosses;
    end else begin
      window_paddr[1] = {
        offer_ppn0, offer_offset[PageOffsetWidth-1:UcIndexLow] + 1'b1, {UcIndexLow{1'b0}}
      };
      window_ok[1] = 1'b1;
    end
  end

  // Rows of the offered block
  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      read_match[b] = read_ok_q[b] && (need_row[b] == read_row_q[b]);
      hold_match[b] = hold_ok_q[b] && (need_row[b] == hold_row_q[b]);
    end
  end

  // Hold copies. A fill write to the row a copy will hold leaves it unusable,
  // because the written way turns valid while the copy keeps its old tag.
  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      capture[b] = steer_valid_i && read_match[b];
      hold_row_d[b] = capture[b] ? need_row[b] : hold_row_q[b];
      hold_ok_d[b]  = (capture[b] || hold_ok_q[b]) &&
          !(fill_wr_grant && (fill_wr_i.index.bank == 1'(b)) &&
            (fill_wr_i.index.row == hold_row_d[b]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_ok_q  <= '0;
      hold_row_q <= '0;
    end else begin
      hold_ok_q  <= hold_ok_d;
      hold_row_q <= hold_row_d;
    end
  end

  // hold tags are only read under hold_ok_q
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < UcBanks; b++) begin
      if (capture[b]) begin
        hold_tags_q[b] <= tag_rdata[b];
      end
    end
  end

  // The compare and slot selection run per bank, once on the read data and
  // once on the hold copy, and only the results are selected and swapped into
  // window order. The row match and the window parity then each drive a few
  // hundred multiplexer inputs late in the path instead of every tag bit early.
  function automatic bank_view_t bank_view(uc_tag_t [UcWays-1:0] tags, logic [UcWays-1:0] live,
                                           logic [UcTagWidth-1:0] ptag);
    bank_view_t              result;
    logic       [UcWays-1:0] left;
    for (int w = 0; w < UcWays; w++) begin
      result.hit[w] = live[w] && (tags[w].ptag == ptag);
    end

    // up to three hit lines, lowest way first
    left = result.hit;
    result.cover_mask = '0;
    result.starts = '0;
    result.cracks = '0;
    for (int j = 0; j < UcMaxWindowLines; j++) begin
      result.slot_valid[j] = 1'b0;
      result.slot_way[j]   = '0;
      for (int w = UcWays - 1; w >= 0; w--) begin
        if (left[w]) begin
          result.slot_valid[j] = 1'b1;
          result.slot_way[j]   = UcWayWidth'(w);
        end
      end
      if (result.slot_valid[j]) begin
        left[result.slot_way[j]] = 1'b0;
      end
    end
    result.extra = left;

    for (int j = 0; j < UcMaxWindowLines; j++) begin
      logic [UcParcelWidth-1:0] first;
      logic [UcEndWidth-1:0] last_end;
      logic [UcWindowParcels-1:0] line_starts;
      logic [UcWindowParcels-1:0] line_cracks;
      first = tags[result.slot_way[j]].first;
      last_end = tags[result.slot_way[j]].last_end;
      line_starts = tags[result.slot_way[j]].starts;
      line_cracks = tags[result.slot_way[j]].cracks;
      result.slot_first[j] = first;
      result.slot_count[j] = UcLineCntWidth'($countones(line_starts) + $countones(line_cracks));
      result.slot_range[j] = uc_range(first, last_end);
      if (result.slot_valid[j]) begin
        result.cover_mask = result.cover_mask | result.slot_range[j];
        result.starts = result.starts | line_starts;
        result.cracks = result.cracks | line_cracks;
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      logic              window;
      logic [UcWays-1:0] live;
      window = offer_offset[UcIndexLow] ^ 1'(b);
      for (int w = 0; w < UcWays; w++) begin
        live[w] = enable_i && window_ok[window] && valid_q[b][need_row[b]][w];
      end
      read_view[b] = bank_view(tag_rdata[b], live, uc_ptag(window_paddr[window]));
      hold_view[b] = bank_view(hold_tags_q[b], live, uc_ptag(window_paddr[window]));
      if (read_match[b]) begin
        view[b] = read_view[b];
      end else if (hold_match[b]) begin
        view[b] = hold_view[b];
      end else begin
        view[b] = '0;
      end
      bank_hit[b] = view[b].hit;
    end
  end

  // Window order
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      logic bank;
      bank             = offer_offset[UcIndexLow] ^ 1'(i);
      hit_way[i]       = view[bank].hit;
      extra_hit[i]     = view[bank].extra;
      slot_valid[i]    = view[bank].slot_valid;
      slot_way[i]      = view[bank].slot_way;
      slot_first[i]    = view[bank].slot_first;
      slot_count[i]    = view[bank].slot_count;
      slot_range[i]    = view[bank].slot_range;
      window_cover[i]  = view[bank].cover_mask;
      window_starts[i] = view[bank].starts;
      window_cracks[i] = view[bank].cracks;
    end
  end

  // Union over both windows. A straddle out of the first window covers parcel 16.
  assign span_cover = {1'b0, window_cover[1][UcWindowParcels-1:0], {UcWindowParcels{1'b0}}} |
      {{UcWindowParcels{1'b0}}, window_cover[0]};
  assign starts = {window_starts[1], window_starts[0]};
  assign cracks = {window_cracks[1], window_cracks[0]};

  // Entry parcel. After a block that fell through, a first instruction at parcel
  // one means the previous block's last instruction straddles; the queue's
  // continuity check catches a wrong guess. The previous block's final record may
  // arrive in this cycle, so the coverage is found both ways and entry_ok picks
  // one late instead of running through the compare.
  assign entry_ok = entry_known_q &&
      !((final_valid_i && (final_i.ptr == prev_ptr_q)) ? final_i.taken : prev_taken_q);
  assign start_here = starts[{1'b0, offer_offset[UcIndexLow-1:1]}];
  assign start_next = starts[{1'b0, offer_offset[UcIndexLow-1:1]}+1'b1];
  assign entry_guess = entry_ok && !start_here && start_next;


  // A block whose rows were not read, or were overwritten by a fill access, is held
  // for a cycle while the lookup reads them again. Sending it down the slow path
  // instead would start a fill of lines that are already there, and that fill's
  // tag read would push the next block out too.
  assign tags_ready_o = !steer_valid_i || !enable_i || blocked_fault ||
      (&(read_match | hold_match));

  assign hit_first_o = steer_valid_i && !blocked_fault && (start_here || (entry_ok && start_next));
  assign cover_plain = uc_covers(
      span_cover,
      starts,
      window_cover[0][UcWindowParcels],
      window_starts[1][0],
      offer_offset[UcIndexLow-1:1],
      1'b0,
      offer_len
  );
  assign cover_entry = uc_covers(
      span_cover,
      starts,
      window_cover[0][UcWindowParcels],
      window_starts[1][0],
      offer_offset[UcIndexLow-1:1],
      1'b1,
      offer_len
  );
  assign hit_full_o = steer_valid_i && !blocked_fault && (entry_guess ? cover_entry : cover_plain);

  // Lane of the first micro-op of each slot, counted from the block's first
  always_comb begin
    logic [LaneWidth-1:0] origin;
    origin = uops_before(starts, cracks, (SpanParcels + 1)'(offer_offset[UcIndexLow-1:1]));
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < UcMaxWindowLines; j++) begin
        logic [SpanParcels:0] first;
        first = (SpanParcels + 1)'(slot_first[i][j]) + (SpanParcels + 1)'(i * UcWindowParcels);
        slot_base[i][j] = uops_before(starts, cracks, first) - origin;
      end
    end
  end

  // Data read of the hit lines. The hit ways are read whenever F1 could take
  // the offered block, and a line write waits while that block hits in the
  // write's bank. Neither waits for the FTQ's path choice, which keeps the
  // steer handshake out of the array enables and the fill unit's grant.
  assign fast_ready_o = read_ready && !wr_steal;
  assign fast_fire = fast_valid_i && fast_ready_o;
  assign bank_busy = steer_valid_i && !blocked_fault && read_ready &&
      (|bank_hit[fill_wr_i.index.bank]);

  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      for (int w = 0; w < UcWays; w++) begin
        logic write_here;
        write_here = fill_wr_grant && (fill_wr_i.index.bank == 1'(b)) &&
            (fill_wr_i.way == UcWayWidth'(w));
        data_req[b][w] = (steer_valid_i && !blocked_fault && fast_ready_o && bank_hit[b][w]) ||
            write_here;
        data_we[b][w] = write_here;
        data_addr[b][w] = write_here ? fill_wr_i.index.row : need_row[b];
      end
    end
  end

  // Replacement touches go out a cycle after the dispatch, which keeps the
  // steer handshake out of the fill unit's age flops. A late touch only
  // changes which other way is least recently used.
  uc_touch_t [1:0] touch_d;
  uc_touch_t [1:0] touch_q;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      touch_d[i].valid = fast_fire && (|hit_way[i]);
      touch_d[i].index.bank = offer_offset[UcIndexLow] ^ 1'(i);
      touch_d[i].index.row = need_row[offer_offset[UcIndexLow]^1'(i)];
      touch_d[i].ways = hit_way[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_q <= '0;
    end else begin
      touch_q <= touch_d;
    end
  end

  assign touch_o = touch_q;

  // Previous steered block, for the entry parcel. The block offered after a
  // steered one is always the next in FTQ order until a squash.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_known_q <= 1'b0;
      prev_ptr_q    <= '0;
      prev_taken_q  <= 1'b0;
    end else begin
      if (squash_i.valid) begin
        entry_known_q <= 1'b0;
      end else if (steer_fire_i) begin
        entry_known_q <= 1'b1;
        prev_ptr_q    <= steer_block_i.ptr;
        prev_taken_q  <= steer_block_i.taken;
      end else if (final_valid_i && (final_i.ptr == prev_ptr_q)) begin
        prev_taken_q <= final_i.taken;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read stages
  // ---------------------------------------------------------------------------
  cu_uc_read u_read (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .steer_valid_i       (steer_valid_i),
      .fire_i              (fast_fire),
      .block_i             (steer_block_i),
      .entry_i             (entry_guess),
      .slot_valid_i        (slot_valid),
      .slot_way_i          (slot_way),
      .slot_count_i        (slot_count),
      .slot_base_i         (slot_base),
      .cover_i             (span_cover),
      .starts_i            (starts),
      .first_straddles_i   (window_cover[0][UcWindowParcels]),
      .second_starts_zero_i(window_starts[1][0]),
      .ready_o             (read_ready),
      .hold_o              (read_hold),
      .cancel_valid_o      (cancel_valid_o),
      .cancel_ptr_o        (cancel_ptr_o),
      .bank_data_i         (data_rdata),
      .final_valid_i       (final_valid_i),
      .final_i             (final_i),
      .squash_i            (squash_i),
      .alloc_valid_o       (alloc_valid_o),
      .alloc_ready_i       (alloc_ready_i),
      .alloc_o             (alloc_o),
      .alloc_uops_o        (alloc_uops_o),
      .end_valid_o         (end_valid_o),
      .end_pc_o            (end_pc_o),
      .end_straddle_o      (end_straddle_o),
      .early_valid_o       (early_valid_o),
      .early_o             (early_o),
      .ev_block_o          (ev_block_o)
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
  `CU_ASSERT_KNOWN(HitFirstKnown, hit_first_o)
  `CU_ASSERT(
      CopyIsOffer,
      steer_valid_i |-> ((offer_offset == steer_block_i.start[PageOffsetWidth-1:1]) && (offer_len == steer_block_i.len) && (offer_ppn0 == steer_block_i.trans.ppn0) && (offer_crosses == steer_block_i.trans.crosses) && (offer_ppn1 == steer_block_i.trans.ppn1) && (blocked_fault == ((steer_block_i.trans.fault0 != FaultNone) || (steer_block_i.trans.fault1 != FaultNone) || steer_block_i.trans.pmp_deny0 || steer_block_i.trans.pmp_deny1))))
  `CU_ASSERT_KNOWN(FastReadyKnown, fast_ready_o)
  `CU_ASSERT_KNOWN(TagGrantKnown, fill_tag_req_ready_o)
  `CU_ASSERT_KNOWN(WriteGrantKnown, fill_wr_ready_o)
  `CU_ASSERT(FastOnlyOnHit, fast_fire |-> hit_first_o)
  `CU_ASSERT(NoFastFault, fast_fire |-> !blocked_fault)
  `CU_ASSERT(FullImpliesFirst, hit_full_o |-> hit_first_o)
  `CU_ASSERT(AtMostThreeLines, steer_valid_i |-> (extra_hit == '0))
  `CU_ASSERT(GrantsExclusive, !(fill_wr_grant && (fill_tag_grant || lookup_read)))
  `CU_ASSERT(WriteOffReadBank, (fill_wr_grant && fast_fire) |-> !(|bank_hit[fill_wr_i.index.bank]))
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

  for (genvar i = 0; i < 2; i++) begin : g_window_check
    for (genvar j = 0; j < UcMaxWindowLines; j++) begin : g_line
      for (genvar k = j + 1; k < UcMaxWindowLines; k++) begin : g_pair
        `CU_ASSERT(LinesDisjoint,
                   steer_valid_i && slot_valid[i][j] && slot_valid[i][k] |->
                   (slot_range[i][j] & slot_range[i][k]) == '0)
      end
    end
  end

`ifndef CU_SYNTHESIS
  // Ways whose tags, as the read register or the hold copy has them, still
  // describe the line: no fill write and no kill of the way since the tag read.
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
                 (data_req[b][w] && !data_we[b][w]) |-> (read_match[b] ? read_fresh_q[b][w] :
                 (hold_match[b] && hold_fresh_q[b][w])))
    end
  end
`endif

  // A kill names an I-cache set, whose bits above the row must be kept per line.
  if (UcRowWidth >= IcacheSetWidth) begin : g_rows_check
    $error("cu_uc: the rows must not cover the whole I-cache set");
  end

  `CU_COVER(CoverHitFull, fast_fire && hit_full_o)
  `CU_COVER(CoverHitTwoWindows, fast_fire && (|hit_way[0]) && (|hit_way[1]))
  `CU_COVER(CoverEntryParcel, fast_fire && entry_guess)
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
