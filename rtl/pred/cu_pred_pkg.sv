// Internal types of the next-fetch predictor

// update buffer entries, made smaller by the reduced build
`ifndef CU_UPD_ENTRIES
`define CU_UPD_ENTRIES 8
`endif

package cu_pred_pkg;

  import cu_pkg::*;

  // BTB indexing
  localparam int unsigned BtbSetWidth = $clog2(BtbSets);
  localparam int unsigned BtbSetLsb = 1;
  localparam int unsigned BtbTagLsb = BtbSetLsb + BtbSetWidth;
  localparam int unsigned BtbTagWidth = VaddrWidth - BtbTagLsb;

  // target compression
  localparam int unsigned TargetHighLsb = 1 + BtbTargetLowWidth;
  localparam int unsigned TargetHighWidth = VaddrWidth - TargetHighLsb;

  // short adds split at this bit
  localparam int unsigned NearLsb = 6;
  localparam int unsigned NearHighWidth = VaddrWidth - NearLsb;

  localparam int unsigned UbtbIdxWidth = $clog2(UbtbEntries);
  localparam int unsigned UbtbTagWidth = VaddrWidth - 1;

  // indirect table: set and tag hash the block start with the path history
  localparam int unsigned IndSetWidth = $clog2(IndSets);
  localparam int unsigned IndTargetWidth = VaddrWidth - 1;
  localparam int unsigned IndCtrWidth = 2;
  localparam int unsigned IndTagPcLsb = 8;
  localparam int unsigned IndTagPathLsb = PathHistWidth - IndTagWidth;

  localparam int unsigned UpdEntries = `CU_UPD_ENTRIES;
  localparam int unsigned UpdIdxWidth = $clog2(UpdEntries);
  localparam int unsigned UpdCountWidth = $clog2(UpdEntries + 1);
  localparam int unsigned UpdStealAbove = UpdEntries - 2;
  // a record waiting this many cycles without a free slot steals one
  localparam int unsigned UpdWaitMax = 15;
  localparam int unsigned UpdWaitWidth = $clog2(UpdWaitMax + 1);

  localparam int unsigned PageBytes = 1 << PageOffsetWidth;
  // a 16-parcel block plus the second half of a straddling instruction
  localparam int unsigned ItlbReachBytes = BlockBytes + ParcelBytes;

  typedef enum logic [BtbCarryWidth-1:0] {
    CarrySame = 2'd0,
    CarryInc  = 2'd1,
    CarryDec  = 2'd2,
    // target not expressible or not yet seen, the slot falls through
    CarryNone = 2'd3
  } btb_carry_e;

  typedef struct packed {
    logic                         valid;
    logic [BlockOffsetWidth-1:0]  offset;
    br_type_e                     br_type;
    logic                         rvc;
    logic [BtbTargetLowWidth-1:0] target_low;
    btb_carry_e                   carry;
  } btb_slot_t;

  typedef struct packed {
    logic [BlockLenWidth-1:0] fall_len;
    btb_slot_t [NumSlots-1:0] slots;
  } btb_data_t;

  typedef struct packed {
    logic [BtbTagWidth-1:0] tag;
    btb_data_t              data;
  } btb_entry_t;

  typedef struct packed {
    logic [IndTagWidth-1:0]    tag;
    // the jump went to the instruction after it, which the back end reports
    // as not taken, so the slot is predicted to fall through
    logic                      fall;
    logic [IndTargetWidth-1:0] target;
  } ind_entry_t;

  // indirect exit of a committed block, checked against the table's counters
  typedef struct packed {
    logic                   valid;
    logic [IndSetWidth-1:0] set;
    // the table supplied the prediction, from this way
    logic                   hit;
    logic [IndWayWidth-1:0] way;
    // no redirect named the jump
    logic                   correct;
    // ways of the set that waiting records are about to write
    logic [IndWays-1:0]     claimed;
  } ind_chk_t;

  // block range and successor, as guessed by the micro-BTB or finally predicted
  typedef struct packed {
    logic [BlockLenWidth-1:0] len;
    br_slot_t [NumSlots-1:0]  slots;
    logic                     taken;
    logic                     taken_slot;
    logic [VaddrWidth-1:0]    target;
  } block_pred_t;

  // BTB half of an update record
  typedef struct packed {
    logic                   we;
    logic                   valid;
    logic [BtbSetWidth-1:0] set;
    logic [BtbWayWidth-1:0] way;
    btb_entry_t             entry;
  } btb_upd_t;

  // indirect-table part of an update record
  typedef struct packed {
    logic                   we;
    logic [IndSetWidth-1:0] set;
    logic [IndWayWidth-1:0] way;
    ind_entry_t             entry;
  } ind_upd_t;

  // direction-predictor half of an update record, without translation and return stack
  typedef struct packed {
    logic                     we;
    ftq_ptr_t                 ptr;
    logic [VaddrWidth-1:0]    start;
    logic [BlockLenWidth-1:0] len;
    br_slot_t [NumSlots-1:0]  slots;
    logic                     taken;
    logic                     taken_slot;
    logic [VaddrWidth-1:0]    target;
    hist_ckpt_t               hist;
    pred_meta_t               meta;
    resolve_t                 resolve;
  } tage_upd_t;

  localparam btb_data_t BtbDataEmpty = '{fall_len: BlockLenWidth'(BlockParcels), slots: '0};

  // The helpers take whole addresses and slots and read only the bits they need.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic [BtbSetWidth-1:0] btb_set(logic [VaddrWidth-1:0] pc);
    return pc[BtbSetLsb+:BtbSetWidth];
  endfunction

  function automatic logic [BtbTagWidth-1:0] btb_tag(logic [VaddrWidth-1:0] pc);
    return pc[BtbTagLsb+:BtbTagWidth];
  endfunction

  // The tag holds the upper ten path bits and the set the lower seven folded
  // with the upper ones, so for one start no two paths share a set and tag.
  function automatic logic [IndSetWidth-1:0] ind_set(logic [VaddrWidth-1:0] pc,
                                                     logic [PathHistWidth-1:0] path);
    return pc[1+:IndSetWidth] ^ path[0+:IndSetWidth] ^ path[IndSetWidth+:IndSetWidth];
  endfunction

  function automatic logic [IndTagWidth-1:0] ind_tag(logic [VaddrWidth-1:0] pc,
                                                     logic [PathHistWidth-1:0] path);
    return pc[IndTagPcLsb+:IndTagWidth] ^ path[IndTagPathLsb+:IndTagWidth];
  endfunction

  function automatic logic is_indirect(br_type_e br_type);
    return (br_type == BrInd) || (br_type == BrIndCall);
  endfunction

  // base + bytes for bytes below 2**NearLsb, with base's upper part already incremented
  function automatic logic [VaddrWidth-1:0] near_add(logic [VaddrWidth-1:0] base,
                                                     logic [NearHighWidth-1:0] base_high_inc,
                                                     logic [NearLsb:0] bytes);
    logic [NearLsb:0] low;
    low = {1'b0, base[NearLsb-1:0]} + bytes;
    return {low[NearLsb] ? base_high_inc : base[VaddrWidth-1:NearLsb], low[NearLsb-1:0]};
  endfunction

  function automatic logic [NearLsb:0] parcel_bytes(logic [BlockLenWidth-1:0] parcels);
    return (NearLsb + 1)'({parcels, 1'b0});
  endfunction

  // bytes from the block start to the end of a slot's instruction
  function automatic logic [NearLsb:0] slot_end_bytes(br_slot_t slot);
    return parcel_bytes(BlockLenWidth'(slot.offset)) +
        (slot.rvc ? (NearLsb + 1)'(ParcelBytes) : (NearLsb + 1)'(2 * ParcelBytes));
  endfunction

  // block length when the block ends after this slot, capped at a full block
  function automatic logic [BlockLenWidth-1:0] slot_end_len(logic [BlockOffsetWidth-1:0] offset,
                                                            logic rvc);
    logic [BlockLenWidth-1:0] len;
    len = BlockLenWidth'(offset) + (rvc ? BlockLenWidth'(1) : BlockLenWidth'(2));
    return (len > BlockLenWidth'(BlockParcels)) ? BlockLenWidth'(BlockParcels) : len;
  endfunction

  function automatic br_slot_t slot_view(btb_slot_t slot);
    br_slot_t view;
    view.valid   = slot.valid;
    view.offset  = slot.offset;
    view.br_type = slot.br_type;
    view.rvc     = slot.rvc;
    return slot.valid ? view : '0;
  endfunction

  function automatic btb_carry_e target_carry(logic [VaddrWidth-1:0] start,
                                              logic [VaddrWidth-1:0] target);
    logic [TargetHighWidth-1:0] high;
    logic [TargetHighWidth-1:0] target_high;
    high        = start[VaddrWidth-1:TargetHighLsb];
    target_high = target[VaddrWidth-1:TargetHighLsb];
    if (target_high == high) begin
      return CarrySame;
    end else if (target_high == high + 1'b1) begin
      return CarryInc;
    end else if (target_high == high - 1'b1) begin
      return CarryDec;
    end
    return CarryNone;
  endfunction

  function automatic logic is_cond(br_slot_t slot);
    return slot.valid && (slot.br_type == BrCond);
  endfunction

  // history bits of a block: one per conditional slot up to the taken one
  function automatic hist_upd_t block_hist(br_slot_t [NumSlots-1:0] slots, logic taken,
                                           logic taken_slot,
                                           logic [NumSlots-1:0][VaddrWidth-1:0] branch_pc);
    hist_upd_t upd;
    logic cond0;
    logic cond1;
    logic taken0;
    logic taken1;
    cond0          = is_cond(slots[0]);
    cond1          = is_cond(slots[1]) && !(taken && !taken_slot);
    taken0         = taken && !taken_slot;
    taken1         = taken && taken_slot;
    upd.count      = {1'b0, cond0} + {1'b0, cond1};
    upd.bits[0]    = cond0 ? taken0 : (cond1 && taken1);
    upd.bits[1]    = cond0 && cond1 && taken1;
    upd.path_valid = taken;
    upd.path_pc    = branch_pc[taken_slot];
    return upd;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
