`include "cu_assert.svh"

// Tag compare of the offered block. We keep our own copy of the block's start,
// range and translation, loaded at the edge that loads the FTQ's steer head, and
// compare it with the tags that the lookup read a cycle ahead or that a hold copy
// keeps. A head is steered by its own compare in the same cycle, which runs from
// registers only. A block offered in its P2 cycle is compared with P2's translation
// and only leaves the result in F1's registers, which drop it in the next cycle
// when its first instruction missed.
module cu_uc_lookup
  import cu_pkg::*;
  import cu_uc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic enable_i,

    // offered block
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

    input logic       final_valid_i,
    input ftq_final_t final_i,
    input squash_t    squash_i,

    // tag arrays and valid bits of the offered block's rows
    input uc_tag_t   [UcBanks-1:0][    UcWays-1:0] tag_rdata_i,
    input logic      [UcBanks-1:0][    UcWays-1:0] row_valid_i,
    input logic      [UcBanks-1:0]                 read_ok_i,
    input logic      [UcBanks-1:0][UcRowWidth-1:0] read_row_i,
    input logic                                    fill_wr_grant_i,
    input uc_index_t                               fill_wr_index_i,

    // rows of the offered block, one copy per group of loads
    output logic [UcBanks-1:0][UcRowWidth-1:0] row_valid_sel_o,
    output logic [UcBanks-1:0][UcRowWidth-1:0] row_data_o,
    output logic                               parity_o,
    output logic                               p2_offer_o,
    output logic                               blocked_fault_o,

    output logic [UcBanks-1:0] read_match_o,
    output logic [UcBanks-1:0] hold_match_o,
    output logic [UcBanks-1:0] capture_o,
    output logic [UcBanks-1:0] hold_ok_o,
    output logic [UcBanks-1:0][UcRowWidth-1:0] hold_row_o,

    output logic    rows_ok_o,
    output logic    tags_ready_o,
    output logic    hit_first_o,
    output logic    hit_full_o,
    output logic    [UcBanks-1:0][UcWays-1:0] bank_hit_o,
    output logic    [1:0][UcWays-1:0] window_hit_o,
    output uc_hit_t hit_o
);

  // Hit lines of one bank row, before they are put in window order
  typedef struct packed {
    logic [UcWays-1:0]                              hit;
    logic [UcWays-1:0]                              extra;
    logic [UcMaxWindowLines-1:0]                    slot_valid;
    logic [UcMaxWindowLines-1:0][UcWayWidth-1:0]    slot_way;
    logic [UcMaxWindowLines-1:0][UcParcelWidth-1:0] slot_first;
    logic [UcMaxWindowLines-1:0][UcEndWidth-1:0]    slot_end;
    logic [UcWindowParcels:0]                       cover_mask;
    logic [UcWindowParcels-1:0]                     starts;
    logic [UcWindowParcels-1:0]                     cracks;
    logic [UcWindowParcels-1:0][BrTypeWidth-1:0]    kinds;
  } bank_view_t;

  // Coverage and starts of one bank row for the head's hit outputs
  typedef struct packed {
    logic [UcWindowParcels:0]   cover_mask;
    logic [UcWindowParcels-1:0] starts;
  } bank_cover_t;

  function automatic logic [UcBanks-1:0][UcRowWidth-1:0] bank_rows(
      logic [PageOffsetWidth-1:1] offset);
    logic [UcBanks-1:0][UcRowWidth-1:0] rows;
    logic [UcRowWidth-1:0] row;
    row = offset[UcTagLow-1:UcIndexLow+1];
    rows[1] = row;
    rows[0] = offset[UcIndexLow] ? row + 1'b1 : row;
    return rows;
  endfunction

  // ---------------------------------------------------------------------------
  // Copy of the offered block
  // ---------------------------------------------------------------------------
  // A block offered in its P2 cycle takes its start from p2_offset_q, which
  // follows P2's start register, and its range and translation from P2 in that
  // cycle. The window key is steered to each bank when the copy loads, so the
  // compare never selects tags by window. The bank that holds the second window
  // of a block in a page's last window looks in the next page.
  logic                                                     copy_queued_q;
  logic [PageOffsetWidth-1:1]                               copy_offset_q;
  logic [PageOffsetWidth-1:1]                               copy_offset_d;
  logic [        UcBanks-1:0][              UcRowWidth-1:0] rows_match_q;
  logic [        UcBanks-1:0][              UcRowWidth-1:0] rows_valid_q;
  logic [        UcBanks-1:0][              UcRowWidth-1:0] rows_data_q;
  logic [        UcBanks-1:0][              UcRowWidth-1:0] rows_next;
  logic [  BlockLenWidth-1:0]                               copy_len_q;
  logic                                                     copy_crosses_q;
  logic                                                     copy_fault_q;
  logic [PageOffsetWidth-1:1]                               p2_offset_q;
  logic [        UcBanks-1:0][              UcTagWidth-1:0] key_bank_q;
  logic [        UcBanks-1:0][PageOffsetWidth-1:UcIndexLow] key_window_bank_q;
  logic [        UcBanks-1:0]                               key_next_page_q;
  logic [        UcBanks-1:0][           UcParcelWidth-1:0] start_bank_q;
  logic                                                     parity_slots_q;
  logic                                                     parity_masks_q;
  logic                                                     parity_kinds_q;
  logic                                                     parity_hits_q;
  logic                                                     parity_head_q;
  logic [  BlockLenWidth-1:0]                               offer_len;
  logic                                                     offer_crosses;
  logic                                                     p2_fault;
  logic                                                     blocked_fault;
  logic [        UcBanks-1:0][              UcTagWidth-1:0] p2_key;
  logic [        UcBanks-1:0]                               head_key_ok;
  logic [        UcBanks-1:0]                               p2_key_ok;

  always_comb begin
    copy_offset_d = p1_fire_i ? p1_offset_i : p2_offset_q;
    if (steer_next_i.queued) begin
      copy_offset_d = steer_next_i.offset;
    end
    rows_next = bank_rows(copy_offset_d);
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
      rows_match_q   <= rows_next;
      rows_valid_q   <= rows_next;
      rows_data_q    <= rows_next;
      copy_len_q     <= steer_next_i.len;
      copy_crosses_q <= steer_next_i.crosses;
      copy_fault_q   <= steer_next_i.fault;
      parity_slots_q <= copy_offset_d[UcIndexLow];
      parity_masks_q <= copy_offset_d[UcIndexLow];
      parity_kinds_q <= copy_offset_d[UcIndexLow];
      parity_hits_q  <= copy_offset_d[UcIndexLow];
      parity_head_q  <= copy_offset_d[UcIndexLow];
      for (int b = 0; b < UcBanks; b++) begin
        logic                                second;
        logic                                next_page;
        logic [PageOffsetWidth-1:UcIndexLow] window;
        second = copy_offset_d[UcIndexLow] ^ 1'(b);
        next_page = second && (&copy_offset_d[PageOffsetWidth-1:UcIndexLow]);
        window    = copy_offset_d[PageOffsetWidth-1:UcIndexLow] + (PageOffsetWidth - UcIndexLow)'(second);
        key_next_page_q[b] <= next_page;
        key_window_bank_q[b] <= window;
        key_bank_q[b] <= uc_ptag(
            {(next_page ? steer_next_i.ppn1 : steer_next_i.ppn0), window, {UcIndexLow{1'b0}}}
        );
        start_bank_q[b] <= copy_offset_d[UcIndexLow-1:1];
      end
    end
  end

  assign p2_fault = (p2_trans_i.fault0 != FaultNone) || (p2_trans_i.fault1 != FaultNone) ||
      p2_trans_i.pmp_deny0 || p2_trans_i.pmp_deny1;

  assign offer_len = copy_queued_q ? copy_len_q : p2_len_i;
  assign offer_crosses = copy_queued_q ? copy_crosses_q : p2_trans_i.crosses;
  assign blocked_fault = copy_queued_q ? copy_fault_q : p2_fault;

  // Window key of each bank. A head's key is the registered one. P2's
  // translation arrives in the cycle and only picks the page of its own key.
  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      p2_key[b] = uc_ptag(
        {
          (key_next_page_q[b] ? p2_trans_i.ppn1 : p2_trans_i.ppn0),
          key_window_bank_q[b],
          {UcIndexLow{1'b0}}
        }
      );
      head_key_ok[b] = !key_next_page_q[b] || copy_crosses_q;
      p2_key_ok[b] = !key_next_page_q[b] || p2_trans_i.crosses;
    end
  end

  assign row_valid_sel_o = rows_valid_q;
  assign row_data_o = rows_data_q;
  assign parity_o = parity_hits_q;
  assign p2_offer_o = steer_valid_i && steer_block_i.p2_offer;

  // Outside the lookup the fault is only read for heads, so it comes from the
  // copy and keeps P2's translation off tags_ready_o and the fill grant.
  assign blocked_fault_o = copy_fault_q;

  // ---------------------------------------------------------------------------
  // Hold copies
  // ---------------------------------------------------------------------------
  // A fill write to the row a copy will hold leaves it unusable, because the
  // written way turns valid while the copy keeps its old tag.
  logic    [UcBanks-1:0]                 read_match;
  logic    [UcBanks-1:0]                 hold_match;
  logic    [UcBanks-1:0]                 capture;
  logic    [UcBanks-1:0]                 hold_ok_q;
  logic    [UcBanks-1:0]                 hold_ok_d;
  logic    [UcBanks-1:0][UcRowWidth-1:0] hold_row_q;
  logic    [UcBanks-1:0][UcRowWidth-1:0] hold_row_d;
  uc_tag_t [UcBanks-1:0][    UcWays-1:0] hold_tags_q;

  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      read_match[b] = read_ok_i[b] && (rows_match_q[b] == read_row_i[b]);
      hold_match[b] = hold_ok_q[b] && (rows_match_q[b] == hold_row_q[b]);
      capture[b] = steer_valid_i && read_match[b];
      hold_row_d[b] = capture[b] ? rows_match_q[b] : hold_row_q[b];
      hold_ok_d[b] = (capture[b] || hold_ok_q[b]) &&
          !(fill_wr_grant_i && (fill_wr_index_i.bank == 1'(b)) &&
            (fill_wr_index_i.row == hold_row_d[b]));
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
        hold_tags_q[b] <= tag_rdata_i[b];
      end
    end
  end

  assign read_match_o = read_match;
  assign hold_match_o = hold_match;
  assign capture_o = capture;
  assign hold_ok_o = hold_ok_q;
  assign hold_row_o = hold_row_q;

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------
  // Every way's tag is compared twice, once with the head's registered key and
  // once with P2's key. The head's hit outputs use only the first, so P2's
  // translation never reaches them, while the record for F1 takes the hits of
  // the offered block by copy_queued_q. The slot selection runs per bank, once
  // on the read data and once on the hold copy, and only the results are
  // selected and swapped into window order. Nothing here adds micro-op counts:
  // F1 places the lines from their first parcels and ends.
  function automatic logic [UcWays-1:0] way_hits(
      uc_tag_t [UcWays-1:0] tags, logic [UcWays-1:0] live, logic [UcTagWidth-1:0] ptag);
    logic [UcWays-1:0] hit;
    for (int w = 0; w < UcWays; w++) begin
      hit[w] = live[w] && (tags[w].ptag == ptag);
    end
    return hit;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_view_t bank_view(uc_tag_t [UcWays-1:0] tags, logic [UcWays-1:0] hit);
    bank_view_t              result;
    logic       [UcWays-1:0] left;
    result.hit = hit;

    // up to three hit lines, lowest way first
    left = hit;
    result.cover_mask = '0;
    result.starts = '0;
    result.cracks = '0;
    result.kinds = '0;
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
      uc_tag_t tag;
      tag = tags[result.slot_way[j]];
      result.slot_first[j] = tag.first;
      result.slot_end[j] = tag.last_end;
      if (result.slot_valid[j]) begin
        result.cover_mask = result.cover_mask | uc_range(tag.first, tag.last_end);
        result.starts = result.starts | tag.starts;
        result.cracks = result.cracks | tag.cracks;
        result.kinds = result.kinds | tag.kinds;
      end
    end
    return result;
  endfunction

  // The head's outputs need only the coverage and the starts. A row never has
  // more than three hit lines, so they merge every hit way without the slot
  // selection.
  function automatic bank_cover_t bank_cover(uc_tag_t [UcWays-1:0] tags, logic [UcWays-1:0] hit);
    bank_cover_t result;
    result = '0;
    for (int w = 0; w < UcWays; w++) begin
      if (hit[w]) begin
        result.cover_mask = result.cover_mask | uc_range(tags[w].first, tags[w].last_end);
        result.starts = result.starts | tags[w].starts;
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [UcBanks-1:0][UcWays-1:0] head_read_hit;
  logic        [UcBanks-1:0][UcWays-1:0] head_hold_hit;
  logic        [UcBanks-1:0][UcWays-1:0] p2_read_hit;
  logic        [UcBanks-1:0][UcWays-1:0] p2_hold_hit;
  bank_view_t  [UcBanks-1:0]             read_view;
  bank_view_t  [UcBanks-1:0]             hold_view;
  bank_view_t  [UcBanks-1:0]             view;
  bank_cover_t [UcBanks-1:0]             head_view;
  logic        [UcBanks-1:0]             start_here_bank;
  logic        [UcBanks-1:0]             start_next_bank;
  logic        [UcBanks-1:0]             start_zero_bank;
  logic        [UcBanks-1:0]             head_here_bank;
  logic        [UcBanks-1:0]             head_next_bank;
  logic        [UcBanks-1:0]             head_zero_bank;

  always_comb begin
    for (int b = 0; b < UcBanks; b++) begin
      logic [UcWays-1:0] head_live;
      logic [UcWays-1:0] p2_live;
      head_live = {UcWays{enable_i && head_key_ok[b]}} & row_valid_i[b];
      p2_live = {UcWays{enable_i && p2_key_ok[b]}} & row_valid_i[b];
      head_read_hit[b] = way_hits(tag_rdata_i[b], head_live, key_bank_q[b]);
      head_hold_hit[b] = way_hits(hold_tags_q[b], head_live, key_bank_q[b]);
      p2_read_hit[b] = way_hits(tag_rdata_i[b], p2_live, p2_key[b]);
      p2_hold_hit[b] = way_hits(hold_tags_q[b], p2_live, p2_key[b]);

      // offered block
      read_view[b] = bank_view(tag_rdata_i[b], copy_queued_q ? head_read_hit[b] : p2_read_hit[b]);
      hold_view[b] = bank_view(hold_tags_q[b], copy_queued_q ? head_hold_hit[b] : p2_hold_hit[b]);
      if (read_match[b]) begin
        view[b] = read_view[b];
      end else if (hold_match[b]) begin
        view[b] = hold_view[b];
      end else begin
        view[b] = '0;
      end
      bank_hit_o[b] = view[b].hit;

      // head only
      if (read_match[b]) begin
        head_view[b] = bank_cover(tag_rdata_i[b], head_read_hit[b]);
      end else if (hold_match[b]) begin
        head_view[b] = bank_cover(hold_tags_q[b], head_hold_hit[b]);
      end else begin
        head_view[b] = '0;
      end

      // First instruction at the start or one parcel after it, looked up in
      // each bank before the window order picks one. The parcel after the last
      // one of a window is the first of the other bank's window.
      start_here_bank[b] = view[b].starts[start_bank_q[b]];
      start_next_bank[b] = view[b].starts[start_bank_q[b]+1'b1];
      start_zero_bank[b] = view[b].starts[0];
      head_here_bank[b]  = head_view[b].starts[start_bank_q[b]];
      head_next_bank[b]  = head_view[b].starts[start_bank_q[b]+1'b1];
      head_zero_bank[b]  = head_view[b].starts[0];
    end
  end

  // Window order, one parity copy per group of fields
  logic [              1:0][UcMaxWindowLines-1:0]                    slot_valid;
  logic [              1:0][UcMaxWindowLines-1:0][   UcWayWidth-1:0] slot_way;
  logic [              1:0][UcMaxWindowLines-1:0][UcParcelWidth-1:0] slot_first;
  logic [              1:0][UcMaxWindowLines-1:0][   UcEndWidth-1:0] slot_end;
  logic [              1:0][          UcWays-1:0]                    extra_hit;
  logic [              1:0][   UcWindowParcels:0]                    window_cover;
  logic [              1:0][ UcWindowParcels-1:0]                    window_starts;
  logic [              1:0][ UcWindowParcels-1:0]                    window_cracks;
  logic [              1:0][ UcWindowParcels-1:0][  BrTypeWidth-1:0] window_kinds;
  logic [  UcSpanParcels:0]                                          span_cover;
  logic [UcSpanParcels-1:0]                                          starts;
  logic [              1:0][   UcWindowParcels:0]                    head_window_cover;
  logic [              1:0][ UcWindowParcels-1:0]                    head_window_starts;
  logic [  UcSpanParcels:0]                                          head_span_cover;
  logic [UcSpanParcels-1:0]                                          head_starts;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      slot_valid[i]         = view[parity_slots_q^1'(i)].slot_valid;
      slot_way[i]           = view[parity_slots_q^1'(i)].slot_way;
      slot_first[i]         = view[parity_slots_q^1'(i)].slot_first;
      slot_end[i]           = view[parity_slots_q^1'(i)].slot_end;
      window_cover[i]       = view[parity_masks_q^1'(i)].cover_mask;
      window_starts[i]      = view[parity_masks_q^1'(i)].starts;
      window_cracks[i]      = view[parity_masks_q^1'(i)].cracks;
      window_kinds[i]       = view[parity_kinds_q^1'(i)].kinds;
      window_hit_o[i]       = view[parity_hits_q^1'(i)].hit;
      extra_hit[i]          = view[parity_hits_q^1'(i)].extra;
      head_window_cover[i]  = head_view[parity_head_q^1'(i)].cover_mask;
      head_window_starts[i] = head_view[parity_head_q^1'(i)].starts;
    end
  end

  // Union over both windows. A straddle out of the first window covers parcel 16.
  assign span_cover = {1'b0, window_cover[1][UcWindowParcels-1:0], {UcWindowParcels{1'b0}}} |
      {{UcWindowParcels{1'b0}}, window_cover[0]};
  assign starts = {window_starts[1], window_starts[0]};
  assign head_span_cover = {
    1'b0, head_window_cover[1][UcWindowParcels-1:0], {UcWindowParcels{1'b0}}
  } | {{UcWindowParcels{1'b0}}, head_window_cover[0]};
  assign head_starts = {head_window_starts[1], head_window_starts[0]};

  // ---------------------------------------------------------------------------
  // Entry parcel and hits
  // ---------------------------------------------------------------------------
  // After a block that fell through, a first instruction at parcel one means the
  // previous block's last instruction straddles; the queue's continuity check
  // catches a wrong guess. The previous block's final record may arrive in this
  // cycle, so the coverage is found both ways and entry_ok picks one late.
  logic     entry_known_q;
  ftq_ptr_t prev_ptr_q;
  logic     prev_taken_q;
  logic     entry_ok;
  logic     start_here;
  logic     start_next;
  logic     entry_guess;
  logic     hit_first;
  logic     head_start_here;
  logic     head_start_next;
  logic     head_entry_guess;
  logic     head_cover_plain;
  logic     head_cover_entry;
  logic     head_hit_first;
  logic     head_hit_full;

  // The block offered after a steered one is always the next in FTQ order until
  // a squash.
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

  assign entry_ok = entry_known_q &&
      !((final_valid_i && (final_i.ptr == prev_ptr_q)) ? final_i.taken : prev_taken_q);

  // offered block, for the record
  assign start_here = start_here_bank[parity_masks_q];
  assign start_next = (&copy_offset_q[UcIndexLow-1:1]) ? start_zero_bank[!parity_masks_q] :
      start_next_bank[parity_masks_q];
  assign entry_guess = entry_ok && !start_here && start_next;
  assign hit_first = !blocked_fault && (start_here || (entry_ok && start_next));

  // head
  assign head_start_here = head_here_bank[parity_head_q];
  assign head_start_next = (&copy_offset_q[UcIndexLow-1:1]) ? head_zero_bank[!parity_head_q] :
      head_next_bank[parity_head_q];
  assign head_entry_guess = entry_ok && !head_start_here && head_start_next;
  assign head_hit_first = !copy_fault_q && (head_start_here || (entry_ok && head_start_next));

  assign head_cover_plain = uc_covers(
      head_span_cover,
      head_starts,
      head_window_cover[0][UcWindowParcels],
      head_window_starts[1][0],
      copy_offset_q[UcIndexLow-1:1],
      1'b0,
      copy_len_q
  );
  assign head_cover_entry = uc_covers(
      head_span_cover,
      head_starts,
      head_window_cover[0][UcWindowParcels],
      head_window_starts[1][0],
      copy_offset_q[UcIndexLow-1:1],
      1'b1,
      copy_len_q
  );
  assign head_hit_full = !copy_fault_q && (head_entry_guess ? head_cover_entry : head_cover_plain);

  // A head whose rows were not read, or were overwritten by a fill access, is
  // held for a cycle while the lookup reads them again. Sending it down the slow
  // path instead would start a fill of lines that are already there, and that
  // fill's tag read would push a later block out in the same way.
  //
  // A P2 block is offered from registers, so F1's ready drops when the copy is a
  // P2 block whose rows are not both held. The block then becomes the head, and
  // its low tags_ready_o makes the lookup read its rows for that cycle. Rows of
  // an offered P2 block are always held. The FTQ reads the two hit outputs only
  // for a head, so they are low for a P2 block.
  assign rows_ok_o = copy_queued_q || (&(read_match | hold_match));

  always_comb begin
    if (p2_offer_o) begin
      tags_ready_o = !enable_i || (&(read_match | hold_match));
    end else begin
      tags_ready_o = !steer_valid_i || !enable_i || copy_fault_q || (&(read_match | hold_match));
    end
  end

  assign hit_first_o = steer_valid_i && !p2_offer_o && head_hit_first;
  assign hit_full_o  = steer_valid_i && !p2_offer_o && head_hit_full;

  // Record for F1
  always_comb begin
    hit_o.first = hit_first;
    hit_o.entry = entry_guess;
    hit_o.fault = blocked_fault;
    hit_o.stale = 1'b0;
    hit_o.slot_valid = slot_valid;
    hit_o.slot_way = slot_way;
    hit_o.slot_first = slot_first;
    hit_o.slot_end = slot_end;
    hit_o.cover_mask = span_cover;
    hit_o.starts = starts;
    hit_o.cracks = {window_cracks[1], window_cracks[0]};
    hit_o.kinds = {window_kinds[1], window_kinds[0]};
    hit_o.first_straddles = window_cover[0][UcWindowParcels];
    hit_o.second_starts_zero = window_starts[1][0];
  end

  // only the pointer, taken bit and translation of the offered block, and the
  // pointer and taken bit of a final record, are read here
  logic unused_inputs;
  assign unused_inputs = ^{steer_block_i, final_i, squash_i.all, squash_i.keep_ptr};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CU_ASSERT_KNOWN(HitFirstKnown, hit_first_o)
  `CU_ASSERT(
      CopyIsOffer,
      steer_valid_i |-> ((copy_offset_q == steer_block_i.start[PageOffsetWidth-1:1]) && (offer_len == steer_block_i.len) && ((copy_queued_q ? key_bank_q[parity_masks_q] : p2_key[parity_masks_q]) == uc_ptag(
      {steer_block_i.trans.ppn0, steer_block_i.start[PageOffsetWidth-1:UcIndexLow], {UcIndexLow{1'b0}}}
      )) && (offer_crosses == steer_block_i.trans.crosses) && (blocked_fault == ((steer_block_i.trans.fault0 != FaultNone) || (steer_block_i.trans.fault1 != FaultNone) || steer_block_i.trans.pmp_deny0 || steer_block_i.trans.pmp_deny1))))
  `CU_ASSERT(P2NotQueued, p2_offer_o |-> !copy_queued_q)
  `CU_ASSERT(FullImpliesFirst, hit_full_o |-> hit_first_o)
  `CU_ASSERT(AtMostThreeLines, steer_valid_i |-> (extra_hit == '0))
  `CU_ASSERT(
      ParityCopies,
      steer_valid_i |-> (parity_slots_q == parity_masks_q) && (parity_kinds_q == parity_hits_q) && (parity_slots_q == parity_hits_q) && (parity_head_q == parity_hits_q) && (parity_hits_q == copy_offset_q[UcIndexLow]))
  `CU_ASSERT(HeadIsQueued, (steer_valid_i && !p2_offer_o) |-> copy_queued_q)
  `CU_ASSERT(
      HeadAsRecord,
      (steer_valid_i && !p2_offer_o) |-> (head_hit_first == hit_first) && (head_entry_guess == entry_guess) && (head_span_cover == span_cover) && (head_starts == starts))

  // kinds only mark starts
  for (genvar b = 0; b < UcBanks; b++) begin : g_kinds_check
    for (genvar p = 0; p < UcWindowParcels; p++) begin : g_parcel
      `CU_ASSERT(KindsAtStarts,
                 steer_valid_i && !view[b].starts[p] |-> (br_type_e'(view[b].kinds[p]) == BrNone))
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_window_check
    for (genvar j = 0; j < UcMaxWindowLines; j++) begin : g_line
      for (genvar k = j + 1; k < UcMaxWindowLines; k++) begin : g_pair
        `CU_ASSERT(LinesDisjoint,
                   steer_valid_i && slot_valid[i][j] && slot_valid[i][k] |-> (uc_range(
                       slot_first[i][j], slot_end[i][j]
                   ) & uc_range(
                       slot_first[i][k], slot_end[i][k]
                   )) == '0)
      end
    end
  end

  `CU_COVER(CoverHitTwoWindows, steer_valid_i && (|window_hit_o[0]) && (|window_hit_o[1]))
  `CU_COVER(CoverEntryParcel, steer_valid_i && hit_first && entry_guess)

endmodule
