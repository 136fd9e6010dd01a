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

endpackage
