// Types of the micro-op cache shared by its lookup, arrays and fill unit

// rows of each bank, made smaller by the reduced build
`ifndef CU_UC_ROWS
`define CU_UC_ROWS 32
`endif

package cu_uc_pkg;

  import cu_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // Sets of 8 ways in two banks. The set is physical address bits 10:5 at 32
  // rows, of which bit 5 (window parity) picks the bank and the bits above it
  // the row. The I-cache set reaches higher, so a row holds windows of several
  // I-cache sets, and the kill check tells them apart by the lowest tag bits.
  localparam int unsigned UcWays = 8;
  localparam int unsigned UcWayWidth = $clog2(UcWays);
  localparam int unsigned UcBanks = 2;
  localparam int unsigned UcRows = `CU_UC_ROWS;
  localparam int unsigned UcRowWidth = $clog2(UcRows);
  localparam int unsigned UcSetHighWidth = IcacheSetWidth - UcRowWidth;
  localparam int unsigned UcLineUops = 8;
  localparam int unsigned UcSlotWidth = $clog2(UcLineUops);
  localparam int unsigned UcLineCntWidth = $clog2(UcLineUops + 1);
  localparam int unsigned UcMaxWindowLines = 3;
  localparam int unsigned UcWindowParcels = WindowBytes / ParcelBytes;
  localparam int unsigned UcParcelWidth = $clog2(UcWindowParcels);
  // a line's end runs to 17 when its last instruction straddles into the next window
  localparam int unsigned UcEndWidth = UcParcelWidth + 1;
  localparam int unsigned UcIndexLow = 5;
  localparam int unsigned UcTagLow = UcIndexLow + 1 + UcRowWidth;
  localparam int unsigned UcTagWidth = PaddrWidth - UcTagLow;
  // a block reads from two windows; lanes count micro-ops from its first one and
  // carry a sign, since lines may start before it
  localparam int unsigned UcSpanParcels = 2 * UcWindowParcels;
  localparam int unsigned UcPosWidth = $clog2(UcSpanParcels);
  localparam int unsigned UcLaneWidth = $clog2(2 * UcMaxWindowLines * UcLineUops + 1) + 1;

  // I-cache kills, one for a fill's eviction and one for the invalidation port
  typedef logic [1:0][IcacheSetWidth-1:0] uc_kill_set_t;
  typedef logic [1:0][IcacheWayWidth-1:0] uc_kill_way_t;

  // ---------------------------------------------------------------------------
  // Array records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  bank;
    logic [UcRowWidth-1:0] row;
  } uc_index_t;

  localparam int unsigned BrTypeWidth = $bits(br_type_e);

  // Tag of one line. The line owns the instructions whose first parcel is
  // marked in starts, all within [first, last_end); cracks marks the starts
  // that became two micro-ops. kinds holds the control-transfer type of the
  // instruction at each start (BrNone elsewhere), as predecode classifies it,
  // so the fast path cuts a block exactly where predecode would without
  // reading data.
  typedef struct packed {
    logic [UcTagWidth-1:0]                       ptag;
    logic [UcParcelWidth-1:0]                    first;
    logic [UcEndWidth-1:0]                       last_end;
    logic [UcWindowParcels-1:0]                  starts;
    logic [UcWindowParcels-1:0]                  cracks;
    logic [UcWindowParcels-1:0][BrTypeWidth-1:0] kinds;
  } uc_tag_t;

  // Micro-op as stored. The pc, FTQ index, block offset, prediction bits and
  // fault fields are rebuilt at read, and so are funct3 and funct7, which the
  // decoders always take from insn.
  typedef struct packed {
    logic [UcParcelWidth-1:0] parcel;
    logic                     rvc;
    logic [31:0]              insn;
    uop_class_e               uclass;
    uop_fn_e                  fn;
    logic                     word;
    reg_ref_t                 rd;
    reg_ref_t                 rs1;
    reg_ref_t                 rs2;
    reg_ref_t                 rs3;
    logic [31:0]              imm;
    logic                     crack_idx;
    logic                     crack_last;
  } uc_uop_t;

  typedef uc_uop_t [UcLineUops-1:0] uc_line_t;

  // ---------------------------------------------------------------------------
  // Fill unit requests
  // ---------------------------------------------------------------------------
  // Tags and valid bits of all ways of one bank row, the cycle after the grant
  typedef struct packed {
    uc_tag_t [UcWays-1:0] tags;
    logic    [UcWays-1:0] valid;
  } uc_tag_rsp_t;

  // Line write: tag and data of one way, and the I-cache ways that own it. The
  // owner is the way of the 64-byte line holding the window; next_way is the
  // way of the following line when the last instruction straddles into it.
  typedef struct packed {
    uc_index_t                 index;
    logic [UcWayWidth-1:0]     way;
    uc_tag_t                   tag;
    logic [IcacheWayWidth-1:0] owner_way;
    logic                      next_valid;
    logic [IcacheWayWidth-1:0] next_way;
    uc_line_t                  line;
  } uc_fill_wr_t;

  // Invalidation of any ways of one bank row, valid bits only
  typedef struct packed {
    uc_index_t         index;
    logic [UcWays-1:0] ways;
  } uc_inv_t;

  // Ways read by a fast-path block, for replacement
  typedef struct packed {
    logic              valid;
    uc_index_t         index;
    logic [UcWays-1:0] ways;
  } uc_touch_t;

  // ---------------------------------------------------------------------------
  // Compare results for the read stages
  // ---------------------------------------------------------------------------
  // Hit lines of a block's two windows, in window order, as F1 registers them.
  // Lines of one window never share a parcel, so their masks are merged over the
  // 32-parcel span. A line is placed from its first parcel and its end alone.
  typedef struct packed {
    logic                                                first;
    logic                                                entry;
    logic                                                fault;
    logic                                                stale;
    logic [1:0][UcMaxWindowLines-1:0]                    slot_valid;
    logic [1:0][UcMaxWindowLines-1:0][UcWayWidth-1:0]    slot_way;
    logic [1:0][UcMaxWindowLines-1:0][UcParcelWidth-1:0] slot_first;
    logic [1:0][UcMaxWindowLines-1:0][UcEndWidth-1:0]    slot_end;
    logic [UcSpanParcels:0]                              cover_mask;
    logic [UcSpanParcels-1:0]                            starts;
    logic [UcSpanParcels-1:0]                            cracks;
    logic [UcSpanParcels-1:0][BrTypeWidth-1:0]           kinds;
    logic                                                first_straddles;
    logic                                                second_starts_zero;
  } uc_hit_t;

  // A block's coverage and prediction check for one end, from the tags alone.
  // taken and last are per block parcel, for the instruction that starts there.
  typedef struct packed {
    logic                        covered;
    logic [BlockUopCntWidth-1:0] count;
    logic [BlockLenWidth-1:0]    exit_len;
    logic [BlockLenWidth-1:0]    end_len;
    logic                        fell_through;
    logic                        straddle;
    logic                        cut;
    logic                        cut_false;
    logic                        cut_mid;
    logic                        cut_jal;
    logic [BlockParcels-1:0]     taken;
    logic [BlockParcels-1:0]     last;
  } uc_end_t;

  // Ends of a provisional block in F1. A final record picks one of the first
  // EndChoices, and EndOwn is the range the block already has.
  typedef enum logic [1:0] {
    EndSlot0,
    EndSlot1,
    EndFall,
    EndOwn
  } end_pick_e;

  localparam int unsigned EndChoices = 3;

  // stage that holds a provisional block when its keep-or-drop is decided
  typedef enum logic [1:0] {
    AtF1,
    AtSkid,
    AtF2
  } verdict_at_e;

  // the final record and the coverage of each end, registered beside the block
  typedef struct packed {
    ftq_ptr_t              ptr;
    verdict_at_e           at;
    logic [EndChoices-1:0] sel;
    logic [EndChoices-1:0] covered;
    // for the cover points
    logic                  p2;
    logic                  same;
    logic                  shorter;
    logic                  longer;
    logic                  next_window;
  } verdict_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic uc_index_t uc_index(logic [PaddrWidth-1:0] addr);
    uc_index_t index;
    index.bank = addr[UcIndexLow];
    index.row  = addr[UcTagLow-1:UcIndexLow+1];
    return index;
  endfunction

  // A kill of a line that a slow-path block has read, before its fill record,
  // keeps the block out of the cache. The lines are those of the block start's
  // half-line and, when used, of the next half-line.
  function automatic logic uc_read_killed(
      logic [PageOffsetWidth-1:0] start, logic [IcacheWayWidth-1:0] way_lo,
      logic [IcacheWayWidth-1:0] way_hi, logic hi_used, logic [1:0] kill_valid,
      uc_kill_set_t kill_set, uc_kill_way_t kill_way);
    logic [IcacheSetWidth-1:0] set_lo;
    logic [IcacheSetWidth-1:0] set_hi;
    logic                      killed;
    set_lo = start[LineOffsetWidth+:IcacheSetWidth];
    set_hi = start[UcIndexLow] ? set_lo + 1'b1 : set_lo;
    killed = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (kill_valid[k] && (((kill_set[k] == set_lo) && (kill_way[k] == way_lo)) ||
                            (hi_used && (kill_set[k] == set_hi) && (kill_way[k] == way_hi)))) begin
        killed = 1'b1;
      end
    end
    return killed;
  endfunction

  // The index bits of the address are not part of the tag.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [UcTagWidth-1:0] uc_ptag(logic [PaddrWidth-1:0] addr);
    return addr[PaddrWidth-1:UcTagLow];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // starts of control transfers, and of direct jumps (jal, c.j)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [UcWindowParcels-1:0] uc_cti_mask(uc_tag_t tag);
    logic [UcWindowParcels-1:0] mask;
    for (int p = 0; p < UcWindowParcels; p++) begin
      mask[p] = br_type_e'(tag.kinds[p]) != BrNone;
    end
    return mask;
  endfunction

  function automatic logic [UcWindowParcels-1:0] uc_jump_mask(uc_tag_t tag);
    logic [UcWindowParcels-1:0] mask;
    for (int p = 0; p < UcWindowParcels; p++) begin
      mask[p] = (br_type_e'(tag.kinds[p]) == BrJump) || (br_type_e'(tag.kinds[p]) == BrCall);
    end
    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // parcels of a window that a line's instructions occupy
  function automatic logic [UcWindowParcels:0] uc_range(logic [UcParcelWidth-1:0] first,
                                                        logic [UcEndWidth-1:0] last_end);
    logic [UcWindowParcels:0] mask;
    for (int p = 0; p <= UcWindowParcels; p++) begin
      mask[p] = (UcEndWidth'(p) >= UcEndWidth'(first)) && (UcEndWidth'(p) < last_end);
    end
    return mask;
  endfunction

  // Coverage of a block by the hit lines of its two windows: its first instruction
  // starts in a line, every parcel up to its end lies in a line, and a straddle out
  // of the first window meets a chain of the second that starts after it.
  function automatic logic uc_covers(logic [UcSpanParcels:0] cover_mask,
                                     logic [UcSpanParcels-1:0] start_mask, logic first_straddles,
                                     logic second_starts_zero, logic [UcParcelWidth-1:0] start,
                                     logic entry, logic [BlockLenWidth-1:0] len);
    logic [UcPosWidth:0] first;
    logic [UcPosWidth:0] stop;
    logic                ok;
    first = (UcPosWidth + 1)'(start) + (UcPosWidth + 1)'(entry);
    stop = (UcPosWidth + 1)'(start) + (UcPosWidth + 1)'(len);
    ok = (first < stop) && start_mask[first[UcPosWidth-1:0]];
    for (int p = 0; p < UcSpanParcels; p++) begin
      if (((UcPosWidth + 1)'(p) >= first) && ((UcPosWidth + 1)'(p) < stop) && !cover_mask[p]) begin
        ok = 1'b0;
      end
    end
    if ((stop > (UcPosWidth + 1)'(UcWindowParcels)) && first_straddles && second_starts_zero) begin
      ok = 1'b0;
    end
    return ok;
  endfunction


  // Control-transfer type of a stored micro-op, as predecode classifies the
  // instruction it came from
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic br_type_e uc_uop_kind(uc_uop_t uop);
    logic rd_link;
    logic rs1_link;
    rd_link  = (uop.rd.idx == 5'd1) || (uop.rd.idx == 5'd5);
    rs1_link = (uop.rs1.idx == 5'd1) || (uop.rs1.idx == 5'd5);
    unique case (uop.uclass)
      UcBranch: return BrCond;
      UcJal:    return rd_link ? BrCall : BrJump;
      UcJalr: begin
        if (rd_link) begin
          return BrIndCall;
        end
        return rs1_link ? BrRet : BrInd;
      end
      default:  return BrNone;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Coverage and cut of a block for one end, over the hit lines' masks. The cut
  // is where predecode would end the block: a predicted slot on a parcel that
  // is not a control transfer of the slot's type and size, a slot inside a
  // 32-bit instruction, or a jal or c.j that the block does not predict taken.
  // A wrong target is left to the check in F2, because it ends the block at
  // its predicted end anyway. The lines' slots are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic uc_end_t uc_end_check(
      uc_hit_t hit, logic [UcParcelWidth-1:0] start, logic entry, logic [BlockLenWidth-1:0] len,
      br_slot_t [NumSlots-1:0] slots, logic taken, logic taken_slot);
    uc_end_t                         result;
    logic     [   UcSpanParcels-1:0] wide_span;
    logic     [      BlockParcels:0] starts_at;
    logic     [    BlockParcels-1:0] cracks_at;
    logic     [    BlockParcels-1:0] wide_at;
    logic     [    BlockParcels-1:0] owned;
    logic     [      BlockParcels:0] slot_here;
    logic     [    BlockParcels-1:0] slot_match;
    logic     [    BlockParcels-1:0] taken_here;
    logic     [    BlockParcels-1:0] point_jal;
    logic     [    BlockParcels-1:0] point_false;
    logic     [    BlockParcels-1:0] point_mid;
    logic     [    BlockParcels-1:0] found;
    logic     [    BlockParcels-1:0] deliver;
    logic     [    BlockParcels-1:0] point_sel;
    logic                            pre_point;
    logic                            has_point;
    logic                            point_taken;
    logic                            straddle_last;
    logic                            later;
    logic     [   BlockLenWidth-1:0] point_end;
    logic     [BlockUopCntWidth-1:0] count;
    br_type_e                        kind_at       [BlockParcels];

    // 32-bit starts, from the next parcel of their own line
    for (int p = 0; p < UcSpanParcels - 1; p++) begin
      wide_span[p] = hit.starts[p] && hit.cover_mask[p+1] && !hit.starts[p+1];
    end
    wide_span[UcWindowParcels-1] = hit.starts[UcWindowParcels-1] && hit.first_straddles;
    wide_span[UcSpanParcels-1] = 1'b0;

    // Block parcels
    starts_at = (BlockParcels + 1)'({1'b0, hit.starts} >> start);
    cracks_at = BlockParcels'(hit.cracks >> start);
    wide_at = BlockParcels'(wide_span >> start);
    for (int k = 0; k < BlockParcels; k++) begin
      kind_at[k] = br_type_e'(hit.kinds[UcPosWidth'(start)+UcPosWidth'(k)]);
    end

    // Slots and points
    slot_here[BlockParcels] = 1'b0;
    for (int k = 0; k < BlockParcels; k++) begin
      logic in_block;
      in_block = BlockLenWidth'(k) < len;
      owned[k] = starts_at[k] && in_block && ((k != 0) || !entry);
      slot_here[k] = 1'b0;
      slot_match[k] = 1'b0;
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (slots[s].valid && (slots[s].offset == BlockOffsetWidth'(k)) && in_block) begin
          slot_here[k] = 1'b1;
          slot_match[k] = (kind_at[k] != BrNone) && (slots[s].br_type == kind_at[k]) &&
              (slots[s].rvc == !wide_at[k]);
        end
      end
      taken_here[k] = taken && slots[taken_slot].valid &&
          (slots[taken_slot].offset == BlockOffsetWidth'(k)) && in_block;
    end
    for (int k = 0; k < BlockParcels; k++) begin
      point_jal[k] = ((kind_at[k] == BrJump) || (kind_at[k] == BrCall)) &&
          !(taken_here[k] && slot_match[k]);
      point_mid[k] = !point_jal[k] && wide_at[k] && slot_here[k+1];
      point_false[k] = !point_jal[k] && !point_mid[k] && slot_here[k] && !slot_match[k];
    end

    // First point
    pre_point = entry && slot_here[0];
    found = owned & (point_jal | point_false | point_mid);
    for (int k = 0; k < BlockParcels; k++) begin
      logic [BlockParcels-1:0] below;
      below = (BlockParcels'(1) << k) - 1'b1;
      deliver[k] = owned[k] && !pre_point && !(|(found & below));
      point_sel[k] = deliver[k] && found[k];
    end
    has_point = pre_point || (|found);

    // Count and end
    count = '0;
    point_end = BlockLenWidth'(1);
    point_taken = 1'b0;
    straddle_last = 1'b0;
    result.cut_false = 1'b0;
    result.cut_mid = pre_point;
    result.cut_jal = 1'b0;
    for (int k = 0; k < BlockParcels; k++) begin
      if (deliver[k]) begin
        count = count + BlockUopCntWidth'(1) + BlockUopCntWidth'(cracks_at[k]);
      end
      if (point_sel[k]) begin
        point_end = BlockLenWidth'(k) + (wide_at[k] ? BlockLenWidth'(2) : BlockLenWidth'(1));
        point_taken = point_jal[k];
        result.cut_false = point_false[k];
        result.cut_mid = point_mid[k];
        result.cut_jal = point_jal[k];
      end
      if (owned[k] && wide_at[k] && (BlockLenWidth'(k + 1) == len)) begin
        straddle_last = 1'b1;
      end
    end

    result.covered = uc_covers(hit.cover_mask, hit.starts, hit.first_straddles,
                               hit.second_starts_zero, start, entry, len);
    result.count = count;
    result.cut = has_point;
    if (has_point) begin
      result.exit_len = point_end;
      result.end_len = (point_end > BlockLenWidth'(BlockParcels)) ? BlockLenWidth'(BlockParcels) :
          point_end;
      result.fell_through = !point_taken;
    end else begin
      result.exit_len = len + BlockLenWidth'(straddle_last);
      result.end_len = len;
      result.fell_through = !taken;
    end
    result.straddle = result.fell_through && (result.exit_len > result.end_len);

    // Prediction bits of each delivered instruction
    later = 1'b0;
    for (int k = BlockParcels - 1; k >= 0; k--) begin
      result.taken[k] = point_sel[k] ? point_jal[k] : taken_here[k];
      result.last[k] = deliver[k] && (point_sel[k] || !later);
      later = later || owned[k];
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
