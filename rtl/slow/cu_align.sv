`include "cu_assert.svh"

// Slow-path stage S1. A block is taken from the steer stage whenever one of the two
// entries is free, normally issues its cache request in the same cycle, waits for the
// response, and leaves for S2 with its parcels rotated so that the block start is
// parcel 0. A block whose request cannot go at once keeps it in its entry until the
// cache takes it. A provisional block also waits for its final record, and requests
// again when the final length reaches a half-line that was not read.
module cu_align
  import cu_pkg::*;
#(
    localparam int unsigned ParcelBits = ParcelBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // blocks from the steer stage
    input  logic         blk_valid_i,
    // high whenever blk_valid_i may be, without waiting for the path choice
    input  logic         blk_may_valid_i,
    output logic         blk_ready_o,
    input  fetch_block_t blk_i,

    // final record of a provisional block
    input logic       final_valid_i,
    input ftq_final_t final_i,

    input squash_t squash_i,

    // the micro-op cache path keeps this provisional block, so its copy here goes
    input logic     cancel_valid_i,
    input ftq_ptr_t cancel_ptr_i,

    // a P2 offer that the FTQ did not enqueue
    input  offer_cancel_t offer_cancel_i,
    output logic          offer_dropped_o,

    // I-cache kills, to mark blocks whose lines left the cache after the read
    input logic                    [1:0] kill_valid_i,
    input cu_uc_pkg::uc_kill_set_t       kill_set_i,
    input cu_uc_pkg::uc_kill_way_t       kill_way_i,

    // instruction cache fetch port
    output logic     ic_req_valid_o,
    output logic     ic_req_may_valid_o,
    input  logic     ic_req_ready_i,
    output ic_req_t  ic_req_o,
    input  logic     ic_resp_valid_i,
    input  ic_resp_t ic_resp_i,
    output logic     ic_flush_o,

    // aligned block to S2
    output logic                                              out_valid_o,
    input  logic                                              out_ready_i,
    output fetch_block_t                                      out_blk_o,
    output logic         [    BlockParcels:0][ParcelBits-1:0] out_parcels_o,
    output fault_e                                            out_fault_lo_o,
    output fault_e                                            out_fault_hi_o,
    output logic         [IcacheWayWidth-1:0]                 out_way_lo_o,
    output logic         [IcacheWayWidth-1:0]                 out_way_hi_o,
    output logic                                              out_hi_used_o,
    output logic                                              out_killed_o
);

  localparam int unsigned AlignParcels = BlockParcels + 1;
  localparam int unsigned HalfParcels = HalfLineBytes / ParcelBytes;
  localparam int unsigned HalfOffsetWidth = $clog2(HalfLineBytes);
  localparam int unsigned HalfIdxWidth = PageOffsetWidth - HalfOffsetWidth;
  localparam int unsigned ShiftWidth = HalfOffsetWidth - 1;
  localparam int unsigned Entries = 2;

  // ---------------------------------------------------------------------------
  // Request helpers
  // ---------------------------------------------------------------------------
  function automatic logic hi_next_page(logic [HalfIdxWidth-1:0] half_idx);
    return &half_idx;
  endfunction

  function automatic fault_e hi_page_fault(logic [HalfIdxWidth-1:0] half_idx, fault_e fault0,
                                           fault_e fault1);
    return hi_next_page(half_idx) ? fault1 : fault0;
  endfunction

  // Fault of each half before the cache answers: the page fault, else an access
  // fault when PMP denies the half's line. The half-line after the start lies in
  // the line after the start's line when the start is in the upper half of its
  // line.
  function automatic fault_e lo_fault(fault_e fault0, logic deny0);
    if (fault0 != FaultNone) begin
      return fault0;
    end
    return deny0 ? FaultAccess : FaultNone;
  endfunction

  function automatic fault_e hi_fault(logic [HalfIdxWidth-1:0] half_idx, fault_e fault0,
                                      fault_e fault1, logic deny0, logic deny1);
    fault_e page;
    page = hi_page_fault(half_idx, fault0, fault1);
    if (page != FaultNone) begin
      return page;
    end
    return (half_idx[0] ? deny1 : deny0) ? FaultAccess : FaultNone;
  endfunction

  // These two read only the fault and PMP fields of the translation.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fault_e trans_lo_fault(trans_t t);
    return lo_fault(t.fault0, t.pmp_deny0);
  endfunction

  function automatic fault_e trans_hi_fault(logic [HalfIdxWidth-1:0] half_idx, trans_t t);
    return hi_fault(half_idx, t.fault0, t.fault1, t.pmp_deny0, t.pmp_deny1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The block, or a 32-bit instruction in its last parcel, reaches the next half-line.
  function automatic logic reaches_hi(logic [ShiftWidth-1:0] shift, logic [BlockLenWidth-1:0] len);
    logic [BlockLenWidth:0] reach;
    reach = (BlockLenWidth + 1)'(shift) + (BlockLenWidth + 1)'(len);
    return reach >= (BlockLenWidth + 1)'(HalfParcels);
  endfunction

  function automatic ic_req_t make_req(logic [PageOffsetWidth-1:1] page_off,
                                       logic [BlockLenWidth-1:0] len, trans_t t);
    ic_req_t req;
    logic [HalfIdxWidth-1:0] half_idx;
    half_idx = page_off[PageOffsetWidth-1:HalfOffsetWidth];
    req.need_lo = (trans_lo_fault(t) == FaultNone);
    req.need_hi = req.need_lo && reaches_hi(page_off[HalfOffsetWidth-1:1], len) &&
        (trans_hi_fault(half_idx, t) == FaultNone);
    req.paddr_lo = {t.ppn0, half_idx, HalfOffsetWidth'(0)};
    if (hi_next_page(half_idx)) begin
      req.paddr_hi = {t.ppn1, HalfIdxWidth'(0), HalfOffsetWidth'(0)};
    end else begin
      req.paddr_hi = {t.ppn0, half_idx + 1'b1, HalfOffsetWidth'(0)};
    end
    return req;
  endfunction

  function automatic logic dropped(ftq_ptr_t ptr, squash_t squash);
    return squash.valid && (squash.all || ftq_younger(ptr, squash.keep_ptr));
  endfunction

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic         [Entries-1:0]                                   ent_valid_q;
  logic         [Entries-1:0]                                   ent_wait_q;
  logic         [Entries-1:0]                                   ent_req_hi_q;
  logic         [Entries-1:0]                                   ent_data_q;
  logic         [Entries-1:0]                                   ent_reissue_q;
  logic         [Entries-1:0]                                   ent_unsent_q;
  fetch_block_t [Entries-1:0]                                   ent_blk_q;
  logic         [Entries-1:0][AlignParcels-1:0][ParcelBits-1:0] ent_parcels_q;
  fault_e                                                       ent_fault_lo_q   [Entries];
  fault_e                                                       ent_fault_hi_q   [Entries];
  logic                                                         head_q;
  logic                                                         pending_q;
  logic                                                         pending_idx_q;

  logic         [Entries-1:0]                                   ent_valid_d;
  logic         [Entries-1:0]                                   ent_wait_d;
  logic         [Entries-1:0]                                   ent_req_hi_d;
  logic         [Entries-1:0]                                   ent_data_d;
  logic         [Entries-1:0]                                   ent_reissue_d;
  logic         [Entries-1:0]                                   ent_unsent_d;
  fetch_block_t [Entries-1:0]                                   ent_blk_d;
  logic         [Entries-1:0][AlignParcels-1:0][ParcelBits-1:0] ent_parcels_d;
  fault_e                                                       ent_fault_lo_d   [Entries];
  fault_e                                                       ent_fault_hi_d   [Entries];
  logic                                                         head_d;
  logic                                                         pending_d;
  logic                                                         pending_idx_d;

  // ---------------------------------------------------------------------------
  // Final record snoop
  // ---------------------------------------------------------------------------
  logic         [Entries-1:0]                                   final_hit;
  logic         [Entries-1:0]                                   final_more;
  logic         [Entries-1:0]                                   ent_cancel;
  logic         [Entries-1:0]                                   ent_offer_cancel;
  logic         [Entries-1:0]                                   ent_drop;
  fetch_block_t [Entries-1:0]                                   blk_now;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      final_hit[e] = final_valid_i && ent_valid_q[e] && ent_wait_q[e] &&
          (final_i.ptr == ent_blk_q[e].ptr);
      blk_now[e] = ent_blk_q[e];
      if (final_hit[e]) begin
        blk_now[e].len        = final_i.len;
        blk_now[e].slots      = final_i.slots;
        blk_now[e].taken      = final_i.taken;
        blk_now[e].taken_slot = final_i.taken_slot;
        blk_now[e].target     = final_i.target;
      end
      // Both cancels name the old contents only. A block loaded in this cycle
      // goes into a free entry, so a new copy of a cancelled offer survives.
      ent_offer_cancel[e] = ent_valid_q[e] && offer_cancel_i.valid &&
          (ent_blk_q[e].ptr == offer_cancel_i.ptr);
      ent_cancel[e] = ent_offer_cancel[e] ||
          (ent_valid_q[e] && cancel_valid_i && (ent_blk_q[e].ptr == cancel_ptr_i));
      ent_drop[e] = ent_cancel[e] || (ent_valid_q[e] && dropped(ent_blk_q[e].ptr, squash_i));
      final_more[e] = final_hit[e] && !ent_drop[e] && !ent_req_hi_q[e] && make_req(
          ent_blk_q[e].start[PageOffsetWidth-1:1], final_i.len, ent_blk_q[e].trans).need_hi;
    end
  end

  // ---------------------------------------------------------------------------
  // Response rotation
  // ---------------------------------------------------------------------------
  logic   [  2*HalfParcels-1:0][ParcelBits-1:0] resp_window;
  logic   [   AlignParcels-1:0][ParcelBits-1:0] resp_rotated;
  logic                                         resp_lo_used;
  logic                                         resp_hi_used;
  fault_e                                       resp_fault_lo;
  fault_e                                       resp_fault_hi;
  fault_e                                       pend_pre_lo;
  fault_e                                       pend_pre_hi;
  logic   [PageOffsetWidth-1:1]                 pend_start;
  logic   [     ShiftWidth-1:0]                 pend_shift;

  // Halves that were not read or came back with an error are zeroed, so the parcels
  // past a fault decode as known values. A page fault or a PMP denial of a half is
  // known before the request; the error bit of a half that was read comes with the
  // response.
  always_comb begin
    pend_start = ent_blk_q[pending_idx_q].start[PageOffsetWidth-1:1];
    pend_pre_lo = trans_lo_fault(ent_blk_q[pending_idx_q].trans);
    pend_pre_hi = trans_hi_fault(pend_start[PageOffsetWidth-1:HalfOffsetWidth],
                                 ent_blk_q[pending_idx_q].trans);
    resp_lo_used = (pend_pre_lo == FaultNone) && !ic_resp_i.err_lo;
    resp_hi_used = ent_req_hi_q[pending_idx_q] && !ic_resp_i.err_hi;
    resp_window = {
      (resp_hi_used ? ic_resp_i.data_hi : HalfLineBits'(0)),
      (resp_lo_used ? ic_resp_i.data_lo : HalfLineBits'(0))
    };
    pend_shift = pend_start[HalfOffsetWidth-1:1];
    for (int j = 0; j < AlignParcels; j++) begin
      resp_rotated[j] = resp_window[5'(pend_shift)+5'(j)];
    end

    resp_fault_lo = pend_pre_lo;
    if (pend_pre_lo == FaultNone && ic_resp_i.err_lo) begin
      resp_fault_lo = FaultAccess;
    end
    resp_fault_hi = pend_pre_hi;
    if (pend_pre_hi == FaultNone && ent_req_hi_q[pending_idx_q] && ic_resp_i.err_hi) begin
      resp_fault_hi = FaultAccess;
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  logic    entries_full;
  logic    tail_idx;
  logic    reissue_held;
  logic    reissue_any;
  logic    reissue_idx;
  logic    blk_need_any;
  logic    blk_squashed;
  ic_req_t blk_req;
  ic_req_t reissue_req;
  logic    unsent_held;
  logic    unsent_go;
  logic    unsent_idx;
  ic_req_t unsent_req;
  logic    entry_req;
  logic    req_fire;
  logic    blk_fire;
  logic    blk_load;
  logic    blk_sent;
  logic    reissue_fire;
  logic    unsent_fire;
  logic    resp_take;

  assign entries_full = &ent_valid_q;
  assign tail_idx = ent_valid_q[head_q] ? ~head_q : head_q;
  assign blk_req = make_req(blk_i.start[PageOffsetWidth-1:1], blk_i.len, blk_i.trans);
  assign blk_need_any = blk_req.need_lo;

  // The steer stage offers no head in a squash cycle, but a P2 offer may come. It is
  // always younger than the block the squash keeps, so it dies on arrival here and the
  // FTQ's cancel of it in the next cycle finds nothing.
  assign blk_squashed = dropped(blk_i.ptr, squash_i);

  // A re-request is raised in the cycle the final record arrives and held until the
  // cache takes it. One that is held goes first; at most one final record arrives a
  // cycle. A re-request always reads both halves: it is only raised when the final
  // length needs the upper one and nothing faults there, so its fields come from
  // the entry alone.
  assign reissue_held = |(ent_valid_q & ent_reissue_q & ~ent_drop);
  assign reissue_any = reissue_held || (|final_more);
  always_comb begin
    if (reissue_held) begin
      reissue_idx = (ent_valid_q[head_q] && ent_reissue_q[head_q]) ? head_q : ~head_q;
    end else begin
      reissue_idx = final_more[1];
    end
    reissue_req = make_req(
      ent_blk_q[reissue_idx].start[PageOffsetWidth-1:1],
      BlockLenWidth'(BlockParcels),
      ent_blk_q[reissue_idx].trans
    );
  end

  // Unsent requests
  assign unsent_held = |(ent_valid_q & ent_unsent_q);
  assign unsent_go   = unsent_held && !ent_drop[unsent_idx];
  assign unsent_idx  = (ent_valid_q[head_q] && ent_unsent_q[head_q]) ? head_q : ~head_q;
  always_comb begin
    unsent_req = make_req(
      ent_blk_q[unsent_idx].start[PageOffsetWidth-1:1],
      ent_blk_q[unsent_idx].len,
      ent_blk_q[unsent_idx].trans
    );
    unsent_req.need_hi = ent_req_hi_q[unsent_idx];
  end

  // The ready looks at nothing but occupancy, so the FTQ can offer a P2 block from
  // registers. A block taken while the port is busy waits unsent in its entry.
  assign blk_ready_o = !entries_full;

  // Port order: re-request, the oldest unsent block, the offered block. Nothing is
  // issued in a squash cycle, because a held request may name a dropped entry, nor
  // while a cancel flushes the outstanding request, because the cache takes the flush
  // alone. When a cancel drops the oldest unsent block, nothing goes in that cycle,
  // which keeps the cancel compare off the request mux.
  assign entry_req = reissue_any || unsent_go;
  assign ic_req_valid_o = !squash_i.valid && !ic_flush_o &&
      (entry_req || (blk_valid_i && !entries_full && !unsent_held && blk_need_any));
  assign ic_req_o = reissue_any ? reissue_req : unsent_held ? unsent_req : blk_req;

  // The request the offered block would make on the slow path. The cache times its
  // fills on this, because blk_valid_i waits on the micro-op cache's hit.
  assign ic_req_may_valid_o = !squash_i.valid && !ic_flush_o &&
      (entry_req || (blk_may_valid_i && !entries_full && !unsent_held && blk_need_any));

  assign req_fire = ic_req_valid_o && ic_req_ready_i;
  assign reissue_fire = req_fire && reissue_any;
  assign unsent_fire = req_fire && !reissue_any && unsent_go;
  assign blk_fire = blk_valid_i && blk_ready_o;
  assign blk_sent = req_fire && !entry_req;

  // The free entry takes the offered block whether or not it comes here, so
  // only the valid and pending bits wait for the path choice.
  assign blk_load = blk_may_valid_i && blk_ready_o;
  assign resp_take = ic_resp_valid_i && pending_q;

  assign ic_flush_o = pending_q && ent_drop[pending_idx_q] && !ic_resp_valid_i;

  // ---------------------------------------------------------------------------
  // Output to S2
  // ---------------------------------------------------------------------------
  logic head_resp;
  logic head_final_ok;
  logic out_fire;
  logic cancel_head;

  assign head_resp = resp_take && (pending_idx_q == head_q);
  assign head_final_ok = !ent_wait_q[head_q] || (final_hit[head_q] && !final_more[head_q]);
  assign out_valid_o = ent_valid_q[head_q] && !ent_reissue_q[head_q] && head_final_ok &&
      (ent_data_q[head_q] || head_resp) && !ent_drop[head_q];
  assign out_fire = out_valid_o && out_ready_i;
  assign cancel_head = ent_cancel[head_q] && !dropped(ent_blk_q[head_q].ptr, squash_i);
  assign offer_dropped_o = |ent_offer_cancel;

  assign out_blk_o = blk_now[head_q];
  assign out_parcels_o = head_resp ? resp_rotated : ent_parcels_q[head_q];
  assign out_fault_lo_o = head_resp ? resp_fault_lo : ent_fault_lo_q[head_q];
  assign out_fault_hi_o = head_resp ? resp_fault_hi : ent_fault_hi_q[head_q];

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------
  always_comb begin
    ent_valid_d    = ent_valid_q;
    ent_wait_d     = ent_wait_q;
    ent_req_hi_d   = ent_req_hi_q;
    ent_data_d     = ent_data_q;
    ent_reissue_d  = ent_reissue_q;
    ent_unsent_d   = ent_unsent_q;
    ent_blk_d      = ent_blk_q;
    ent_parcels_d  = ent_parcels_q;
    ent_fault_lo_d = ent_fault_lo_q;
    ent_fault_hi_d = ent_fault_hi_q;
    head_d         = head_q;
    pending_d      = pending_q;
    pending_idx_d  = pending_idx_q;

    // final records
    for (int e = 0; e < Entries; e++) begin
      if (final_hit[e]) begin
        ent_blk_d[e]  = blk_now[e];
        ent_wait_d[e] = 1'b0;
        if (final_more[e]) begin
          ent_reissue_d[e] = 1'b1;
        end
      end
    end

    // responses
    if (resp_take) begin
      pending_d = 1'b0;
      ent_data_d[pending_idx_q] = 1'b1;
      ent_parcels_d[pending_idx_q] = resp_rotated;
      ent_fault_lo_d[pending_idx_q] = resp_fault_lo;
      ent_fault_hi_d[pending_idx_q] = resp_fault_hi;
    end
    if (ic_flush_o) begin
      pending_d = 1'b0;
    end

    // head moves to S2, or is cancelled
    if (out_fire || cancel_head) begin
      ent_valid_d[head_q] = 1'b0;
      head_d = ~head_q;
    end

    // requests
    if (reissue_fire) begin
      ent_reissue_d[reissue_idx] = 1'b0;
      ent_unsent_d[reissue_idx]  = 1'b0;
      ent_data_d[reissue_idx]    = 1'b0;
      ent_req_hi_d[reissue_idx]  = 1'b1;
      pending_d                  = 1'b1;
      pending_idx_d              = reissue_idx;
    end
    if (unsent_fire) begin
      ent_unsent_d[unsent_idx] = 1'b0;
      pending_d                = 1'b1;
      pending_idx_d            = unsent_idx;
    end
    if (blk_load) begin
      ent_wait_d[tail_idx] = blk_i.provisional;
      ent_req_hi_d[tail_idx] = blk_req.need_hi;
      ent_data_d[tail_idx] = !blk_need_any;
      ent_reissue_d[tail_idx] = 1'b0;
      ent_unsent_d[tail_idx] = 1'b0;
      ent_blk_d[tail_idx] = blk_i;
      ent_parcels_d[tail_idx] = '0;
      ent_fault_lo_d[tail_idx] = trans_lo_fault(blk_i.trans);
      ent_fault_hi_d[tail_idx] =
          trans_hi_fault(blk_i.start[PageOffsetWidth-1:HalfOffsetWidth], blk_i.trans);
    end
    if (blk_fire && !blk_squashed) begin
      ent_valid_d[tail_idx] = 1'b1;
      if (blk_sent) begin
        pending_d     = 1'b1;
        pending_idx_d = tail_idx;
      end else if (blk_need_any) begin
        ent_unsent_d[tail_idx] = 1'b1;
      end
    end

    // squash
    for (int e = 0; e < Entries; e++) begin
      if (ent_drop[e]) begin
        ent_valid_d[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q   <= '0;
      ent_wait_q    <= '0;
      ent_req_hi_q  <= '0;
      ent_data_q    <= '0;
      ent_reissue_q <= '0;
      ent_unsent_q  <= '0;
      head_q        <= 1'b0;
      pending_q     <= 1'b0;
      pending_idx_q <= 1'b0;
    end else begin
      ent_valid_q   <= ent_valid_d;
      ent_wait_q    <= ent_wait_d;
      ent_req_hi_q  <= ent_req_hi_d;
      ent_data_q    <= ent_data_d;
      ent_reissue_q <= ent_reissue_d;
      ent_unsent_q  <= ent_unsent_d;
      head_q        <= head_d;
      pending_q     <= pending_d;
      pending_idx_q <= pending_idx_d;
    end
  end

  // block records and parcels need no reset
  always_ff @(posedge clk_i) begin
    ent_blk_q      <= ent_blk_d;
    ent_parcels_q  <= ent_parcels_d;
    ent_fault_lo_q <= ent_fault_lo_d;
    ent_fault_hi_q <= ent_fault_hi_d;
  end

  logic unused_final;
  assign unused_final = ^{final_i.override, final_i.meta, final_i.ras};

  // I-cache ways of each entry, for the micro-op cache's fill unit
  logic [Entries-1:0][IcacheWayWidth-1:0] ent_way_lo_q;
  logic [Entries-1:0][IcacheWayWidth-1:0] ent_way_hi_q;
  logic                                   resp_killed;

  always_ff @(posedge clk_i) begin
    if (resp_take) begin
      ent_way_lo_q[pending_idx_q] <= ic_resp_i.way_lo;
      ent_way_hi_q[pending_idx_q] <= ic_resp_i.way_hi;
    end
  end

  logic [Entries-1:0] ent_killed_q;
  logic [Entries-1:0] ent_kill_now;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      ent_kill_now[e] = cu_uc_pkg::uc_read_killed(
        ent_blk_q[e].start[PageOffsetWidth-1:0],
        ent_way_lo_q[e],
        ent_way_hi_q[e],
        ent_req_hi_q[e],
        kill_valid_i,
        kill_set_i,
        kill_way_i
      );
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      if (resp_take && (pending_idx_q == 1'(e))) begin
        ent_killed_q[e] <= resp_killed;
      end else if (ent_data_q[e] && ent_kill_now[e]) begin
        ent_killed_q[e] <= 1'b1;
      end
    end
  end

  assign resp_killed = cu_uc_pkg::uc_read_killed(
      ent_blk_q[pending_idx_q].start[PageOffsetWidth-1:0],
      ic_resp_i.way_lo,
      ic_resp_i.way_hi,
      ent_req_hi_q[pending_idx_q],
      kill_valid_i,
      kill_set_i,
      kill_way_i
  );
  assign out_killed_o = head_resp ? resp_killed : (ent_killed_q[head_q] || ent_kill_now[head_q]);

  assign out_way_lo_o = head_resp ? ic_resp_i.way_lo : ent_way_lo_q[head_q];
  assign out_way_hi_o = head_resp ? ic_resp_i.way_hi : ent_way_hi_q[head_q];
  assign out_hi_used_o = ent_req_hi_q[head_q];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CU_ASSERT_KNOWN(BlkReadyKnown, blk_ready_o)
  `CU_ASSERT_KNOWN(IcReqValidKnown, ic_req_valid_o)
  `CU_ASSERT(BlkWithinMayValid, blk_valid_i |-> blk_may_valid_i)
  `CU_ASSERT(IcReqWithinMayValid, ic_req_valid_o |-> ic_req_may_valid_o)
  `CU_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `CU_ASSERT(IcRespExpected, ic_resp_valid_i |-> pending_q)
  `CU_ASSERT(IcOneOutstanding, req_fire |-> (!pending_q || ic_resp_valid_i))
  `CU_ASSERT(NoFlushWithRequest, !(ic_flush_o && ic_req_valid_o))
  `CU_ASSERT(DispatchIntoFree, blk_fire |-> !ent_valid_q[tail_idx])
  `CU_ASSERT(BlkSentIsOwn, blk_sent |-> blk_fire && blk_need_any && !blk_squashed)
  `CU_ASSERT(LoadIntoFree, blk_load |-> !ent_valid_q[tail_idx])
  `CU_ASSERT(FireLoads, blk_fire |-> blk_load)
  `CU_ASSERT(PendingEntryValid, pending_q |-> ent_valid_q[pending_idx_q])
  `CU_ASSERT(HeadValidWhenAny, |ent_valid_q |-> ent_valid_q[head_q])
  `CU_ASSERT(OneFinalMore, $onehot0(final_more))
  `CU_ASSERT(ReissueReadsBoth, reissue_any |-> (reissue_req.need_lo && reissue_req.need_hi))
  `CU_ASSERT(ReissueNamesLive, reissue_fire |-> ent_valid_q[reissue_idx] && !ent_drop[reissue_idx])
  `CU_ASSERT(EntriesInOrder, &ent_valid_q |-> ftq_younger(ent_blk_q[~head_q].ptr,
                                                          ent_blk_q[head_q].ptr))
  `CU_COVER(BothEntries, &ent_valid_q)
  `CU_COVER(Reissue, reissue_fire)
  `CU_COVER(ReissueWithFinal, reissue_fire && !reissue_held)
  `CU_COVER(Flush, ic_flush_o)
  `CU_COVER(CancelHead, cancel_head)
  `CU_COVER(CancelTail, cancel_valid_i && ent_drop[~head_q] && !dropped(ent_blk_q[~head_q].ptr,
                                                                        squash_i))
  `CU_COVER(CancelFlush, ic_flush_o && !squash_i.valid)

  // The cancel comes in the cycle after the block's final record, and finds the
  // block in an entry or, when it left in that cycle, in S2.
  logic [Entries-1:0] ent_named;
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      ent_named[e] = ent_valid_q[e] && (ent_blk_q[e].ptr == cancel_ptr_i);
    end
  end
  `CU_COVER(CancelUnreadUpper, cancel_valid_i && !squash_i.valid && (|(ent_named & $past
            (final_more))))
  `CU_ASSERT(CancelWaiting, cancel_valid_i && !squash_i.valid |-> $past(final_valid_i) && ($past
                            (final_i.ptr) == cancel_ptr_i) && ((|ent_named) || ($past(out_fire)
                            && ($past(out_blk_o.ptr) == cancel_ptr_i))))

  // A cancelled P2 offer is provisional and has no final record, so it never
  // leaves S1 before its cancel. Only a copy loaded in the cancel cycle stays.
  `CU_ASSERT(OfferCancelWaits, (|ent_offer_cancel) |-> ((ent_offer_cancel & ~ent_wait_q) == '0))
  `CU_ASSERT(
      OfferCancelGone,
      (offer_cancel_i.valid && !(blk_fire && (blk_i.ptr == offer_cancel_i.ptr))) |=> !((ent_valid_q[0] && (ent_blk_q[0].ptr == $past
      (offer_cancel_i.ptr))) || (ent_valid_q[1] && (ent_blk_q[1].ptr == $past(offer_cancel_i.ptr)
      ))))
  `CU_ASSERT(OfferCancelNotOut, out_valid_o |-> !ent_offer_cancel[head_q])
  `CU_COVER(OfferCancelFlush, ic_flush_o && (|ent_offer_cancel))
  `CU_COVER(OfferCancelReload, (|ent_offer_cancel) && blk_fire && (blk_i.ptr == offer_cancel_i.ptr))

  // A block taken with a registered ready is held in its entry, and keeps its request
  // there until the port is free. It is never sent twice.
  logic blk_waits;
  assign blk_waits = blk_fire && !blk_squashed && blk_need_any && !blk_sent;

  `CU_ASSERT(TakenBlockHeld, blk_fire && !blk_squashed |=> ent_valid_q[$past(tail_idx)])
  `CU_ASSERT(TakenBlockUnsent, blk_waits |=> ent_unsent_q[$past(tail_idx)])
  `CU_ASSERT(UnsentHasNoData, (ent_valid_q & ent_unsent_q & ent_data_q) == '0)
  `CU_ASSERT(UnsentNotPending, pending_q |-> !ent_unsent_q[pending_idx_q])
  `CU_ASSERT(UnsentNamesLive, unsent_fire |-> ent_valid_q[unsent_idx] && !ent_drop[unsent_idx])
  `CU_ASSERT(UnsentSentOnce, unsent_fire |=> !ent_unsent_q[$past(unsent_idx)])
  `CU_ASSERT(SquashDropsArrival, blk_fire && squash_i.valid |-> blk_squashed)
  `CU_COVER(TakenWaits, blk_waits)
  `CU_COVER(TakenWaitsCache, blk_fire && !squash_i.valid && blk_need_any && !ic_req_ready_i)
  `CU_COVER(TakenWaitsReissue, blk_fire && !squash_i.valid && blk_need_any && reissue_any)
  `CU_COVER(TakenWaitsUnsent, blk_fire && !squash_i.valid && blk_need_any && unsent_held)
  `CU_COVER(TakenWaitsFlush, blk_fire && blk_need_any && ic_flush_o && !squash_i.valid)
  `CU_COVER(TakenInSquash, blk_fire && squash_i.valid)
  `CU_COVER(UnsentSent, unsent_fire)
  `CU_COVER(UnsentReissued, reissue_fire && ent_unsent_q[reissue_idx])
  `CU_COVER(UnsentCancelled, |(ent_valid_q & ent_unsent_q & ent_drop) && !squash_i.valid)

endmodule
