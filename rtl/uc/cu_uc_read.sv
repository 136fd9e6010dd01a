`include "cu_assert.svh"

// Read stages of the fast path. F1 takes the hit lines from the data arrays and
// places the block's micro-ops in lanes from the registered compare, and forms the
// coverage, micro-op count and prediction check for every end that the final
// prediction can still choose. A provisional block waits in F1 for its final record,
// which picks one of those ends. F2 allocates the block's placeholders and writes
// its micro-ops in one go, in FTQ order with the slow path.
module cu_uc_read
  import cu_pkg::*;
  import cu_uc_pkg::*;
#(
    localparam int unsigned ParcelBits = ParcelBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // offered block and its compare, and its dispatch
    input  logic          steer_valid_i,
    input  logic          fire_i,
    input  fetch_block_t  block_i,
    input  uc_hit_t       hit_i,
    input  logic          rows_ok_i,
    output logic          ready_o,
    output logic          hold_o,
    output logic          cancel_valid_o,
    output ftq_ptr_t      cancel_ptr_o,
    input  offer_cancel_t offer_cancel_i,
    input  logic          write_i,

    input uc_line_t [UcBanks-1:0][UcWays-1:0] bank_data_i,

    // ends that P3 can choose for the block it holds
    input logic        p3_choice_valid_i,
    input end_choice_t p3_choice_i,

    input logic       final_valid_i,
    input ftq_final_t final_i,
    input squash_t    squash_i,

    output logic                           alloc_valid_o,
    input  logic                           alloc_ready_i,
    output uopq_alloc_t                    alloc_o,
    output uop_t        [MaxBlockUops-1:0] alloc_uops_o,
    input  ftq_ptr_t                       alloc_next_ptr_i,

    output logic                  end_valid_o,
    output logic [VaddrWidth-1:0] end_pc_o,
    output logic                  end_straddle_o,

    output logic            early_valid_o,
    output early_redirect_t early_o,

    output logic ev_block_o
);

  localparam int unsigned Lanes = MaxBlockUops;
  localparam int unsigned LowWidth = LineOffsetWidth;


  // The stored micro-op of a compressed instruction holds its expansion, not the
  // fetched parcel. For the prediction check we only need the parcel's size, its
  // control-transfer type and target, so we encode a compressed instruction with
  // exactly those (c.j, c.jr, c.jalr, c.beqz, c.bnez) and a c.nop for the rest.
  // An illegal compressed instruction keeps its own parcel. The function reads
  // only the fields that decide those, so the rest stays unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ParcelBits-1:0] rvc_parcel(uc_uop_t uop);
    logic [ParcelBits-1:0] parcel;
    logic [          31:0] imm;
    imm    = uop.imm;
    parcel = 16'h0001;
    unique case (uop.uclass)
      UcJal: begin
        parcel = {
          3'b101, imm[11], imm[4], imm[9:8], imm[10], imm[6], imm[7], imm[3:1], imm[5], 2'b01
        };
      end
      UcJalr: begin
        parcel = {3'b100, (uop.rd.idx != 5'd0), uop.rs1.idx, 5'd0, 2'b10};
      end
      UcBranch: begin
        parcel = {
          2'b11, (uop.fn == FnBne), imm[8], imm[4:3], 3'd0, imm[7:6], imm[2:1], imm[5], 2'b01
        };
      end
      UcIllegal: begin
        parcel = uop.insn[ParcelBits-1:0];
      end
      default: begin
        parcel = 16'h0001;
      end
    endcase
    return parcel;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // F1 register
  // ---------------------------------------------------------------------------
  logic         f1_valid_q;
  logic         f1_new_q;
  fetch_block_t f1_block_q;
  uc_hit_t      f1_hit_q;
  end_choice_t  f1_choice_q;
  logic         f1_choice_ok_q;

  logic         f1_final_now;
  fetch_block_t f1_block;
  logic         f1_dead;
  logic         f1_cancelled;
  logic         f1_squashed;
  logic         f1_drop;
  logic         f1_move;
  logic         f1_load;
  logic         f1_bounce;
  logic         preempt;

  logic         f2_valid_q;
  logic         f2_empties;
  logic         skid_valid_q;

  assign f1_final_now = f1_valid_q && final_valid_i && (final_i.ptr == f1_block_q.ptr);
  assign f1_block = f1_final_now ? block_final(f1_block_q, final_i) : f1_block_q;

  // A P2 block leaves F1 in the cycle after its offer when its first instruction
  // missed, its translation faults or a fill changed its rows after the tag read.
  // The slow path took it too and keeps it.
  assign f1_dead = f1_valid_q && f1_block_q.p2_offer &&
      (!f1_hit_q.first || f1_hit_q.fault || f1_hit_q.stale);
  assign f1_cancelled = f1_valid_q && offer_cancel_i.valid &&
      (offer_cancel_i.ptr == f1_block_q.ptr);
  assign f1_squashed = squash_i.valid && (squash_i.all || ftq_younger(
      f1_block_q.ptr, squash_i.keep_ptr
  ));
  assign f1_drop = f1_squashed || f1_cancelled || f1_dead || f1_bounce;

  // ---------------------------------------------------------------------------
  // Ends of the F1 block
  // ---------------------------------------------------------------------------
  // A provisional block's final record may come late in the cycle straight from
  // P3, so we check the block for each end that P3 can choose (after slot 0,
  // after slot 1, or at the recorded fallthrough) from the BTB entry in P3's
  // registers, and for the range the block already has. The record then only
  // picks one. P3 holds a P2 block in its F1 cycle and a provisional head in its
  // steer cycle, so F1 keeps the last entry it saw for its block.
  logic                                                                  choice_live;
  end_choice_t                                                           choice;
  logic                                                                  choice_ok;
  logic        [           3:0][BlockLenWidth-1:0]                       end_len;
  logic        [           3:0][     NumSlots-1:0][$bits(br_slot_t)-1:0] end_slots;
  logic        [           3:0]                                          end_taken;
  logic        [           3:0]                                          end_taken_slot;
  uc_end_t     [           3:0]                                          ends;
  end_pick_e                                                             final_pick;
  logic        [EndChoices-1:0]                                          final_sel;
  end_pick_e                                                             f1_pick;

  assign choice_live = p3_choice_valid_i && (p3_choice_i.ptr == f1_block_q.ptr);
  assign choice = choice_live ? p3_choice_i : f1_choice_q;
  assign choice_ok = choice_live || f1_choice_ok_q;

  always_comb begin
    end_len[EndSlot0] = cu_pred_pkg::slot_end_len(choice.slots[0].offset, choice.slots[0].rvc);
    end_slots[EndSlot0] = {br_slot_t'('0), choice.slots[0]};
    end_taken[EndSlot0] = 1'b1;
    end_taken_slot[EndSlot0] = 1'b0;

    end_len[EndSlot1] = cu_pred_pkg::slot_end_len(choice.slots[1].offset, choice.slots[1].rvc);
    end_slots[EndSlot1] = choice.slots;
    end_taken[EndSlot1] = 1'b1;
    end_taken_slot[EndSlot1] = 1'b1;

    end_len[EndFall] = choice.fall_len;
    end_slots[EndFall] = choice.slots;
    end_taken[EndFall] = 1'b0;
    end_taken_slot[EndFall] = 1'b0;

    end_len[EndOwn] = f1_block_q.len;
    end_slots[EndOwn] = f1_block_q.slots;
    end_taken[EndOwn] = f1_block_q.taken;
    end_taken_slot[EndOwn] = f1_block_q.taken_slot;

    for (int e = 0; e < 4; e++) begin
      ends[e] = uc_end_check(
        f1_hit_q,
        f1_block_q.start[UcIndexLow-1:1],
        f1_hit_q.entry,
        end_len[e],
        end_slots[e],
        end_taken[e],
        end_taken_slot[e]
      );
    end
  end

  // The final record only selects. A range that is none of P3's ends cannot
  // happen, and would bounce the block to the slow path.
  always_comb begin
    if (!final_i.taken) begin
      final_pick = EndFall;
    end else if (final_i.taken_slot) begin
      final_pick = EndSlot1;
    end else begin
      final_pick = EndSlot0;
    end
    for (int e = 0; e < EndChoices; e++) begin
      final_sel[e] = choice_ok && (final_pick == end_pick_e'(e)) && (final_i.len == end_len[e]) &&
          (!final_i.taken || choice.slots[final_i.taken_slot].valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Keep or bounce
  // ---------------------------------------------------------------------------
  // A provisional block, which the slow path holds too, waits in F1 for its final
  // range and then moves on like a final block. The record and the coverage of
  // each end are registered beside it, and in the next cycle the selected end's
  // coverage decides. When it is covered the slow path drops its copy, otherwise
  // we drop ours (a bounce) from whichever stage holds it. The record never
  // reaches an output in its own cycle, because it comes late from P3.
  logic     verdict_valid_q;
  verdict_t verdict_q;
  logic     verdict_valid_d;
  verdict_t verdict_d;
  logic     keep;
  logic     bounce;
  logic     skid_bounce;
  logic     f2_bounce;

  assign keep = |(verdict_q.sel & verdict_q.covered);
  assign bounce = verdict_valid_q && !keep;
  assign f1_bounce = bounce && (verdict_q.at == AtF1);
  assign skid_bounce = bounce && (verdict_q.at == AtSkid);
  assign f2_bounce = bounce && (verdict_q.at == AtF2);
  assign cancel_valid_o = verdict_valid_q && keep;
  assign cancel_ptr_o = verdict_q.ptr;

  always_comb begin
    logic [BlockLenWidth:0] start_parcel;
    start_parcel = (BlockLenWidth + 1)'(f1_block_q.start[UcIndexLow-1:1]);
    verdict_valid_d = f1_final_now && f1_block_q.provisional && !f1_drop && !preempt;
    verdict_d.ptr = f1_block_q.ptr;
    if (!f1_move) begin
      verdict_d.at = AtF1;
    end else if (f2_empties) begin
      verdict_d.at = AtF2;
    end else begin
      verdict_d.at = AtSkid;
    end
    verdict_d.sel = final_sel;
    for (int e = 0; e < EndChoices; e++) begin
      verdict_d.covered[e] = ends[e].covered;
    end
    verdict_d.p2 = f1_block_q.p2_offer;
    verdict_d.same = final_i.len == f1_block_q.len;
    verdict_d.shorter = final_i.len < f1_block_q.len;
    verdict_d.longer = final_i.len > f1_block_q.len;
    verdict_d.next_window =
        (start_parcel + (BlockLenWidth + 1)'(f1_block_q.len) <= (BlockLenWidth + 1)'(UcWindowParcels)) &&
        (start_parcel + (BlockLenWidth + 1)'(final_i.len) > (BlockLenWidth + 1)'(UcWindowParcels));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_q <= 1'b0;
    end else begin
      verdict_valid_q <= verdict_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (verdict_valid_d) begin
      verdict_q <= verdict_d;
    end
  end

  // The block moves on with every end, and F2 takes the one the record picked.
  assign f1_pick = f1_final_now ? final_pick : EndOwn;
  assign f1_move = f1_valid_q && !f1_drop && !f1_block.provisional && !skid_valid_q;

  // F1 can take a block whenever the skid entry behind it is free, and the ready
  // reads nothing but our registers. A final block moves on in that cycle. A
  // provisional one whose record has not come gives way to the offered block and
  // is left to the slow path, because the offered block's read replaces its
  // lines. That only happens when P3 stalls.
  //
  // A P2 block whose rows the lookup lost to a fill is not taken. It would miss
  // or bounce, and its slow-path copy would start a fill whose tag read loses
  // the next block's rows in turn.
  assign ready_o = (!f1_valid_q || !skid_valid_q || f1_dead) && rows_ok_i;
  assign f1_load = steer_valid_i && ready_o;
  assign preempt = (f1_load || write_i) && f1_valid_q && !f1_move && !f1_drop;

  // A fill write waits while a final block in F1 holds lines it has not used
  // yet. A provisional block lets it through and gives way like above when its
  // record has not come, because a write may change the read data.
  assign hold_o  = f1_valid_q && !f1_dead && skid_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_new_q <= 1'b0;
    end else begin
      f1_new_q <= fire_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else if (fire_i) begin
      f1_valid_q <= 1'b1;
    end else if (f1_move || f1_drop || preempt) begin
      f1_valid_q <= 1'b0;
    end
  end

  // The data registers take the offered block whenever F1 can take one, so that
  // only f1_valid_q waits for the steer handshake.
  always_ff @(posedge clk_i) begin
    if (f1_load) begin
      f1_block_q  <= block_i;
      f1_hit_q    <= hit_i;
      f1_choice_q <= p3_choice_i;
    end else begin
      if (f1_final_now) begin
        f1_block_q <= f1_block;
      end
      if (choice_live) begin
        f1_choice_q <= p3_choice_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_choice_ok_q <= 1'b0;
    end else if (f1_load) begin
      f1_choice_ok_q <= p3_choice_valid_i && (p3_choice_i.ptr == block_i.ptr);
    end else if (choice_live) begin
      f1_choice_ok_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // F1 lanes and parcels
  // ---------------------------------------------------------------------------
  // Each line's first lane and micro-op count come from the registered starts
  // and cracks while the lines are read.
  uc_line_t [           1:0][UcMaxWindowLines-1:0]                     lines;
  logic     [           1:0][UcMaxWindowLines-1:0][   UcLaneWidth-1:0] slot_base;
  logic     [           1:0][UcMaxWindowLines-1:0][UcLineCntWidth-1:0] slot_count;
  logic     [     Lanes-1:0]                                           lane_valid;
  uc_uop_t  [     Lanes-1:0]                                           lane_uop;
  logic     [     Lanes-1:0][      UcPosWidth-1:0]                     lane_pos;
  logic     [BlockParcels:0][      ParcelBits-1:0]                     parcels;

  // Cached micro-ops that start before a parcel of the two-window span
  function automatic logic [UcLaneWidth-1:0] uops_before(logic [UcSpanParcels-1:0] start_mask,
                                                         logic [UcSpanParcels-1:0] crack_mask,
                                                         logic [UcSpanParcels:0] parcel);
    logic [UcLaneWidth-1:0] count;
    count = '0;
    for (int p = 0; p < UcSpanParcels; p++) begin
      if ((UcSpanParcels + 1)'(p) < parcel) begin
        count = count + UcLaneWidth'(start_mask[p]) + UcLaneWidth'(crack_mask[p]);
      end
    end
    return count;
  endfunction

  always_comb begin
    logic [UcLaneWidth-1:0] origin;
    origin = uops_before(f1_hit_q.starts, f1_hit_q.cracks,
                         (UcSpanParcels + 1)'(f1_block_q.start[UcIndexLow-1:1]));
    for (int i = 0; i < 2; i++) begin
      logic [UcWindowParcels-1:0] window_starts;
      logic [UcWindowParcels-1:0] window_cracks;
      window_starts = f1_hit_q.starts[i*UcWindowParcels+:UcWindowParcels];
      window_cracks = f1_hit_q.cracks[i*UcWindowParcels+:UcWindowParcels];
      for (int j = 0; j < UcMaxWindowLines; j++) begin
        logic [UcSpanParcels:0] first;
        logic [UcWindowParcels-1:0] range;
        first = (UcSpanParcels + 1)'(f1_hit_q.slot_first[i][j]) +
            (UcSpanParcels + 1)'(i * UcWindowParcels);
        range = UcWindowParcels'(uc_range(f1_hit_q.slot_first[i][j], f1_hit_q.slot_end[i][j]));
        slot_base[i][j] = uops_before(f1_hit_q.starts, f1_hit_q.cracks, first) - origin;
        slot_count[i][j] =
            UcLineCntWidth'($countones(window_starts & range) + $countones(window_cracks & range));
        lines[i][j] = bank_data_i[f1_block_q.start[UcIndexLow]^1'(i)][f1_hit_q.slot_way[i][j]];
      end
    end
  end

  always_comb begin
    for (int n = 0; n < Lanes; n++) begin
      lane_valid[n] = 1'b0;
      lane_uop[n]   = '0;
      lane_pos[n]   = '0;
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < UcMaxWindowLines; j++) begin
          logic [UcLaneWidth-1:0] k;
          k = UcLaneWidth'(n) - slot_base[i][j];
          if (f1_hit_q.slot_valid[i][j] && !k[UcLaneWidth-1] &&
              (k < UcLaneWidth'(slot_count[i][j]))) begin
            lane_valid[n] = 1'b1;
            lane_uop[n]   = lane_uop[n] | lines[i][j][k[UcSlotWidth-1:0]];
            lane_pos[n]   = lane_pos[n] | {1'(i), lines[i][j][k[UcSlotWidth-1:0]].parcel};
          end
        end
      end
    end
  end

  // Block parcel q is the low half of the instruction that starts there, or the
  // high half of a full-size one that starts just before it.
  //
  // Span parcel 16 is the one parcel two hit lines can share, when a line of the
  // first window straddles into it and a line of the second window starts there.
  // We take the straddle's high half alone. No covered block uses the other line,
  // and its parcel may not match the straddle's bytes (a compressed instruction
  // is stored expanded), so merging it could change a jal target or a crack.
  always_comb begin
    for (int q = 0; q <= BlockParcels; q++) begin
      logic [UcPosWidth:0] at;
      logic                straddled;
      at = (UcPosWidth + 1)'(f1_block_q.start[UcIndexLow-1:1]) + (UcPosWidth + 1)'(q);
      straddled = f1_hit_q.first_straddles && (at == (UcPosWidth + 1)'(UcWindowParcels));
      parcels[q] = '0;
      for (int n = 0; n < Lanes; n++) begin
        if (lane_valid[n] && !lane_uop[n].crack_idx) begin
          if (!straddled && ((UcPosWidth + 1)'(lane_pos[n]) == at)) begin
            parcels[q] = parcels[q] |
                (lane_uop[n].rvc ? rvc_parcel(lane_uop[n]) : lane_uop[n].insn[15:0]);
          end
          if (!lane_uop[n].rvc && ((UcPosWidth + 1)'(lane_pos[n]) + 1'b1 == at)) begin
            parcels[q] = parcels[q] | lane_uop[n].insn[31:16];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Skid entry and F2 register
  // ---------------------------------------------------------------------------
  typedef struct packed {
    fetch_block_t                          block;
    logic                                  entry;
    uc_end_t [3:0]                         ends;
    end_pick_e                             pick;
    logic [Lanes-1:0]                      lane_valid;
    uc_uop_t [Lanes-1:0]                   lane_uop;
    logic [Lanes-1:0][UcPosWidth-1:0]      lane_pos;
    logic [BlockParcels:0][ParcelBits-1:0] parcels;
  } f2_stage_t;

  f2_stage_t                                     f1_out;
  f2_stage_t                                     skid_q;
  f2_stage_t                                     f2_in;
  fetch_block_t                                  f2_block_q;
  logic                                          f2_entry_q;
  uc_end_t      [           3:0]                 f2_ends_q;
  end_pick_e                                     f2_pick_q;
  uc_end_t                                       f2_end;
  logic         [     Lanes-1:0]                 f2_lane_valid_q;
  uc_uop_t      [     Lanes-1:0]                 f2_lane_uop_q;
  logic         [     Lanes-1:0][UcPosWidth-1:0] f2_lane_pos_q;
  logic         [BlockParcels:0][ParcelBits-1:0] f2_parcels_q;
  logic                                          skid_drop;
  logic                                          f2_early_done_q;
  logic                                          f2_drop;
  logic                                          f2_fire;
  logic                                          f2_load;
  logic                                          skid_load;
  logic                                          early_taken;
  logic                                          f2_next;

  assign f1_out.block = f1_block;
  assign f1_out.entry = f1_hit_q.entry;
  assign f1_out.ends = ends;
  assign f1_out.pick = f1_pick;
  assign f1_out.lane_valid = lane_valid;
  assign f1_out.lane_uop = lane_uop;
  assign f1_out.lane_pos = lane_pos;
  assign f1_out.parcels = parcels;

  assign f2_drop = f2_bounce || (squash_i.valid && (squash_i.all || ftq_younger(
      f2_block_q.ptr, squash_i.keep_ptr
  )));
  assign skid_drop = skid_bounce || (squash_i.valid && (squash_i.all || ftq_younger(
      skid_q.block.ptr, squash_i.keep_ptr
  )));
  assign f2_fire = f2_valid_q && alloc_ready_i && !f2_drop;
  assign f2_empties = !f2_valid_q || f2_fire || f2_drop;
  assign early_taken = early_valid_o && squash_i.valid && !squash_i.all &&
      (squash_i.keep_ptr == f2_block_q.ptr);

  // F2 takes the skid entry first. F1 only moves while the skid entry is
  // empty, so the two never compete.
  assign f2_in = skid_valid_q ? skid_q : f1_out;
  assign f2_load = f2_empties && ((skid_valid_q && !skid_drop) || f1_move);
  assign skid_load = f1_move && !f2_empties;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q      <= 1'b0;
      f2_early_done_q <= 1'b0;
      skid_valid_q    <= 1'b0;
    end else begin
      if (f2_load) begin
        f2_valid_q      <= 1'b1;
        f2_early_done_q <= 1'b0;
      end else begin
        if (f2_fire || f2_drop) begin
          f2_valid_q <= 1'b0;
        end
        if (early_taken) begin
          f2_early_done_q <= 1'b1;
        end
      end

      if (skid_load) begin
        skid_valid_q <= 1'b1;
      end else if (f2_empties || skid_drop) begin
        skid_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_load) begin
      skid_q <= f1_out;
    end
    if (f2_load) begin
      f2_block_q      <= f2_in.block;
      f2_entry_q      <= f2_in.entry;
      f2_ends_q       <= f2_in.ends;
      f2_pick_q       <= f2_in.pick;
      f2_lane_valid_q <= f2_in.lane_valid;
      f2_lane_uop_q   <= f2_in.lane_uop;
      f2_lane_pos_q   <= f2_in.lane_pos;
      f2_parcels_q    <= f2_in.parcels;
    end
  end

  // ---------------------------------------------------------------------------
  // F2 allocation and micro-ops
  // ---------------------------------------------------------------------------
  // The count, the ends and each instruction's prediction bits were checked in
  // F1. The check on the rebuilt parcels stays only for the early redirect,
  // whose target needs the instruction bytes.
  logic         [ BlockUopCntWidth-1:0] pd_count;
  logic         [       VaddrWidth-1:0] pd_first_pc;
  logic         [       VaddrWidth-1:0] pd_exit_pc;
  logic                                 pd_fell_through;
  logic         [       VaddrWidth-1:0] pd_end_pc;
  logic                                 pd_straddle;
  logic         [    MaxBlockInsns-1:0] pd_insn_valid;
  pd_insn_t     [    MaxBlockInsns-1:0] pd_insn;
  logic                                 pd_early_valid;

  // The start and the entry parcel drive the lanes' pcs and the allocation as
  // well as the check, where every pc and target compare reads the start. The
  // check takes its own copies, loaded exactly like the F2 register, so that
  // neither net is buffered as one long chain, and the start's upper bits plus
  // one, so that the incrementer sits before the register. The copies are reset only so
  // that synthesis keeps them apart, because Yosys merges flops of the same
  // type whose inputs are the same.
  logic         [       VaddrWidth-1:0] f2_start_check_q;
  logic         [VaddrWidth-1:LowWidth] f2_up_inc_check_q;
  logic                                 f2_entry_check_q;
  fetch_block_t                         check_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_start_check_q  <= '0;
      f2_up_inc_check_q <= '0;
      f2_entry_check_q  <= 1'b0;
    end else if (f2_load) begin
      f2_start_check_q  <= f2_in.block.start;
      f2_up_inc_check_q <= f2_in.block.start[VaddrWidth-1:LowWidth] + 1'b1;
      f2_entry_check_q  <= f2_in.entry;
    end
  end

  always_comb begin
    check_block       = f2_block_q;
    check_block.start = f2_start_check_q;
  end

  cu_pdcheck u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s1_load_i     (1'b0),
      .s1_blk_i      ('0),
      .s1_parcels_i  ('0),
      .s1_fault_lo_i (FaultNone),
      .s1_fault_hi_i (FaultNone),
      .valid_i       (f2_valid_q),
      .blk_i         (check_block),
      .parcels_i     (f2_parcels_q),
      .fault_lo_i    (FaultNone),
      .fault_hi_i    (FaultNone),
      .entry_i       (f2_entry_check_q),
      .alloc_slot_i  ('0),
      .up_inc_i      (f2_up_inc_check_q),
      .count_o       (pd_count),
      .first_pc_o    (pd_first_pc),
      .exit_pc_o     (pd_exit_pc),
      .fell_through_o(pd_fell_through),
      .end_pc_o      (pd_end_pc),
      .straddle_o    (pd_straddle),
      .insn_valid_o  (pd_insn_valid),
      .insn_o        (pd_insn),
      .early_valid_o (pd_early_valid),
      .early_o       (early_o)
  );

  // Offsets reach at most 17 parcels past the start, so one incrementer of the
  // upper bits serves every pc.
  logic [VaddrWidth-1:LowWidth] start_up_inc;
  assign start_up_inc = f2_block_q.start[VaddrWidth-1:LowWidth] + 1'b1;

  function automatic logic [VaddrWidth-1:0] pc_at(logic [VaddrWidth-1:0] base,
                                                  logic [VaddrWidth-1:LowWidth] up_inc,
                                                  logic [BlockLenWidth-1:0] offset);
    logic [LowWidth:0] low;
    low = {1'b0, base[LowWidth-1:0]} + (LowWidth + 1)'({offset, 1'b0});
    return {(low[LowWidth] ? up_inc : base[VaddrWidth-1:LowWidth]), low[LowWidth-1:0]};
  endfunction

  assign f2_end = f2_ends_q[f2_pick_q];

  assign alloc_valid_o = f2_valid_q && !f2_bounce;
  assign alloc_o.ptr = f2_block_q.ptr;
  assign alloc_o.count = f2_end.count;
  assign alloc_o.first_pc = pc_at(f2_block_q.start, start_up_inc, BlockLenWidth'(f2_entry_q));
  assign alloc_o.exit_pc = pc_at(f2_block_q.start, start_up_inc, f2_end.exit_len);
  assign alloc_o.fell_through = f2_end.fell_through;
  assign alloc_o.from_fast = 1'b1;

  // The redirect waits until the block is the next to allocate, so that an older
  // slow-path block can still raise its own first.
  assign f2_next = f2_block_q.ptr == alloc_next_ptr_i;
  assign early_valid_o = pd_early_valid && !f2_early_done_q && !f2_bounce && f2_next;
  assign end_valid_o = f2_fire;
  assign end_pc_o = pc_at(f2_block_q.start, start_up_inc, f2_end.end_len);
  assign end_straddle_o = f2_end.straddle;
  assign ev_block_o = f2_fire;

  // The stored parcel was used up in F1.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int n = 0; n < Lanes; n++) begin
      uc_uop_t                  src;
      uop_t                     uop;
      logic    [  UcPosWidth:0] rel;
      logic    [    LowWidth:0] low;
      logic    [VaddrWidth-1:0] pc;
      logic                     in_block;
      src = f2_lane_uop_q[n];
      rel = (UcPosWidth + 1)'(f2_lane_pos_q[n]) - (UcPosWidth + 1)'(f2_block_q.start[UcIndexLow-1:1]);
      low = {1'b0, f2_block_q.start[LowWidth-1:0]} + (LowWidth + 1)'({rel, 1'b0});
      pc = {
        (low[LowWidth] ? start_up_inc : f2_block_q.start[VaddrWidth-1:LowWidth]), low[LowWidth-1:0]
      };
      in_block = rel < (UcPosWidth + 1)'(BlockParcels);

      uop = '0;
      uop.pc = {{(Xlen - VaddrWidth) {pc[VaddrWidth-1]}}, pc};
      uop.ftq = f2_block_q.ptr;
      uop.offset = BlockOffsetWidth'(rel);
      uop.rvc = src.rvc;
      uop.insn = src.insn;
      uop.uclass = src.uclass;
      uop.fn = src.fn;
      uop.funct3 = src.insn[14:12];
      uop.funct7 = src.insn[31:25];
      uop.word = src.word;
      uop.rd = src.rd;
      uop.rs1 = src.rs1;
      uop.rs2 = src.rs2;
      uop.rs3 = src.rs3;
      uop.imm = src.imm;
      uop.crack_idx = src.crack_idx;
      uop.crack_last = src.crack_last;
      uop.fault = FaultNone;
      uop.fault_second = 1'b0;
      uop.from_uc = 1'b1;
      uop.pred_taken = in_block && src.crack_last && f2_end.taken[BlockOffsetWidth'(rel)];
      uop.block_end = in_block && src.crack_last && f2_end.last[BlockOffsetWidth'(rel)];
      alloc_uops_o[n] = uop;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // The choice's pointer is compared live, and the ends' coverage went to the
  // registered record in F1.
  logic unused_fields;
  assign unused_fields = ^{choice.ptr, f2_end.covered};

  // predecode's prediction bits of an instruction, for the check of ours
  function automatic logic [1:0] pd_bits(logic [MaxBlockInsns-1:0] valid,
                                         pd_insn_t [MaxBlockInsns-1:0] insn,
                                         logic [BlockOffsetWidth-1:0] offset);
    logic [1:0] bits;
    bits = '0;
    for (int m = 0; m < MaxBlockInsns; m++) begin
      if (valid[m] && (insn[m].offset == offset)) begin
        bits = {insn[m].pred_taken, insn[m].block_end};
      end
    end
    return bits;
  endfunction

  // A bounced block leaves F2 unchecked, because its end is not covered.
  logic f2_live;
  assign f2_live = f2_valid_q && !f2_bounce;

  logic [Lanes-1:0] lanes_used;
  always_comb begin
    for (int n = 0; n < Lanes; n++) begin
      lanes_used[n] = BlockUopCntWidth'(n) < f2_end.count;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CU_ASSERT_KNOWN(ReadyKnown, ready_o)
  `CU_ASSERT_KNOWN(AllocValidKnown, alloc_valid_o)
  `CU_ASSERT_KNOWN(EarlyValidKnown, early_valid_o)
  `CU_ASSERT(FireIntoFree, fire_i |-> ready_o)
  `CU_ASSERT(FireLoads, fire_i |-> f1_load)
  `CU_ASSERT(LoadEmpties, (f1_valid_q && f1_load) |-> (f1_move || f1_drop || preempt))
  `CU_ASSERT(WriteSparesF1, (write_i && f1_valid_q) |-> (f1_move || f1_drop || preempt))
  // a path never takes a final record in the cycle it takes the block
  `CU_ASSERT(NoFinalAtFire, fire_i |-> !(final_valid_i && (final_i.ptr == block_i.ptr)))
  `CU_ASSERT(FireNotDropped, fire_i |-> !squash_i.valid || block_i.p2_offer)
  `CU_ASSERT(F2OlderThanF1, f1_valid_q && f2_valid_q |-> ftq_younger(f1_block_q.ptr, f2_block_q.ptr
                            ))
  `CU_ASSERT(SkidBehindF2, skid_valid_q |-> f2_valid_q && ftq_younger(skid_q.block.ptr,
                                                                      f2_block_q.ptr))
  `CU_ASSERT(SkidOlderThanF1, f1_valid_q && skid_valid_q |-> ftq_younger(f1_block_q.ptr,
                                                                         skid_q.block.ptr))
  `CU_ASSERT(SkidFinal, skid_valid_q |-> !skid_q.block.provisional)
  `CU_ASSERT(SkidHeld, skid_valid_q && !f2_empties && !skid_drop |=> skid_valid_q && $stable
                       (skid_q.block.ptr))
  `CU_ASSERT(OneLoadFromF1, !(f1_move && skid_valid_q))
  `CU_ASSERT(CancelOrBounce, !(cancel_valid_o && bounce))
  `CU_ASSERT(NoPreemptAtFinal, !(f1_final_now && preempt))
  `CU_ASSERT(
      VerdictFindsBlock,
      verdict_valid_q |-> (verdict_q.at == AtF1) ? (f1_valid_q && (f1_block_q.ptr == verdict_q.ptr)) : (verdict_q.at == AtSkid) ? (skid_valid_q && (skid_q.block.ptr == verdict_q.ptr)) : (f2_valid_q && (f2_block_q.ptr == verdict_q.ptr)))
  `CU_ASSERT(MoveOnlyFinal, f1_move |-> !f1_block.provisional)
  `CU_ASSERT(F2Final, f2_valid_q |-> !f2_block_q.provisional)
  `CU_ASSERT(AllocFromFast, alloc_valid_o |-> alloc_o.from_fast)
  `CU_ASSERT(AllocCountMax, alloc_valid_o |-> alloc_o.count <= BlockUopCntWidth'(MaxBlockUops))
  `CU_ASSERT(LanesCoverCount, f2_live |-> &(f2_lane_valid_q | ~lanes_used))
  `CU_ASSERT(EarlyNamesF2, early_valid_o |-> f2_valid_q && (early_o.ptr == f2_block_q.ptr))
  `CU_ASSERT(AllocStable, (alloc_valid_o && !alloc_ready_i && !f2_drop) |=> (f2_valid_q && $stable
                          (alloc_o.ptr)))
  `CU_ASSERT(P2StaysOnlyOnHit, (f1_valid_q && !f1_new_q && $past(f1_block_q.p2_offer)) |-> $past
                               (f1_hit_q.first && !f1_hit_q.stale && !f1_hit_q.fault))
  `CU_ASSERT(CancelledGone, offer_cancel_i.valid |=> !(f1_valid_q && (f1_block_q.ptr == $past
                            (offer_cancel_i.ptr))) && !(skid_valid_q && (skid_q.block.ptr == $past
                            (offer_cancel_i.ptr))) && !(f2_valid_q && (f2_block_q.ptr == $past
                            (offer_cancel_i.ptr))))
  `CU_ASSERT(
      CancelNamesF1,
      offer_cancel_i.valid |-> !(skid_valid_q && (skid_q.block.ptr == offer_cancel_i.ptr)) && !(f2_valid_q && (f2_block_q.ptr == offer_cancel_i.ptr)))
  `CU_ASSERT(
      P3HoldsP2Block,
      (f1_valid_q && f1_new_q && f1_block_q.p2_offer && !f1_drop) |-> (p3_choice_valid_i && (p3_choice_i.ptr == f1_block_q.ptr)))
  `CU_ASSERT(FinalIsAnEnd, (f1_final_now && f1_block_q.provisional && !f1_drop) |-> (|final_sel))
  `CU_ASSERT(FinalSlotsOfEnd,
             (f1_final_now && (|final_sel)) |-> (final_i.slots == end_slots[final_pick]))
  `CU_ASSERT(OwnRangeCovered,
             (f1_valid_q && !f1_block_q.provisional && !f1_drop) |-> ends[EndOwn].covered)
  `CU_ASSERT(
      CountAsChecked,
      f2_live |-> (pd_count == f2_end.count) && (pd_exit_pc == alloc_o.exit_pc) && (pd_fell_through == f2_end.fell_through) && (pd_end_pc == end_pc_o) && (pd_straddle == f2_end.straddle) && (pd_first_pc == alloc_o.first_pc))
  for (genvar n = 0; n < Lanes; n++) begin : g_lane_check
    `CU_ASSERT(PredBitsAsChecked,
               (f2_live && lanes_used[n] && alloc_uops_o[n].crack_last) |->
               ({alloc_uops_o[n].pred_taken, alloc_uops_o[n].block_end} ==
                pd_bits(
                   pd_insn_valid, pd_insn, alloc_uops_o[n].offset
               )))
  end
  `CU_ASSERT(
      CheckCopies,
      f2_valid_q |-> (f2_start_check_q == f2_block_q.start) && (f2_entry_check_q == f2_entry_q))
  `CU_ASSERT(CutAsChecked,
             f2_live |-> (f2_end.cut ? pd_early_valid : (!pd_early_valid || early_o.taken)))

  // Every start of a line that F1 uses has the kind of its micro-op
  for (genvar i = 0; i < 2; i++) begin : g_kinds_check
    for (genvar j = 0; j < UcMaxWindowLines; j++) begin : g_line
      for (genvar u = 0; u < UcLineUops; u++) begin : g_uop
        `CU_ASSERT(KindsOfUops,
                   (f1_valid_q && !f1_dead && f1_hit_q.slot_valid[i][j] &&
                    (u < slot_count[i][j]) && !lines[i][j][u].crack_idx) |->
                   (br_type_e'(f1_hit_q.kinds[UcPosWidth'(i*UcWindowParcels)+UcPosWidth'(lines[i][j][u].parcel)]) ==
                    uc_uop_kind(
                       lines[i][j][u]
                   )))
      end
    end
  end

  `CU_COVER(
      P2FirstMiss,
      f1_valid_q && f1_new_q && f1_block_q.p2_offer && !f1_hit_q.first && !f1_hit_q.fault && !f1_hit_q.stale)
  `CU_COVER(P2HitKept, cancel_valid_o && verdict_q.p2 && verdict_q.same)
  `CU_COVER(P2HitShortened, cancel_valid_o && verdict_q.p2 && verdict_q.shorter)
  `CU_COVER(P2HitLengthened, cancel_valid_o && verdict_q.p2 && verdict_q.longer)
  `CU_COVER(P2LengthenNextWindow, cancel_valid_o && verdict_q.p2 && verdict_q.next_window)
  `CU_COVER(P2OfferCancelled, f1_cancelled)
  `CU_COVER(P3Preempted, preempt)
  `CU_COVER(FastCutFalseSlot, f2_fire && f2_end.cut_false)
  `CU_COVER(FastCutMidInsn, f2_fire && f2_end.cut_mid)
  `CU_COVER(FastCutJal, f2_fire && f2_end.cut_jal)
  `CU_COVER(CoverBounce, bounce)
  `CU_COVER(CoverCancel, cancel_valid_o)
  `CU_COVER(BounceInSkid, skid_bounce)
  `CU_COVER(BounceInF2, f2_bounce)
  `CU_COVER(CancelFromSkid, cancel_valid_o && (verdict_q.at == AtSkid))
  `CU_COVER(Fast17Uops, f2_fire && (f2_end.count == BlockUopCntWidth'(MaxBlockUops)))
  `CU_COVER(CoverFastEarly, early_valid_o)
  `CU_COVER(CoverFastEarlyWaits,
            f2_valid_q && !f2_bounce && pd_early_valid && !f2_early_done_q && !f2_next)
  `CU_COVER(CoverF2Wait, f2_valid_q && !alloc_ready_i)
  `CU_COVER(CoverSkidUsed, skid_load)
  `CU_COVER(CoverSkidToF2, f2_load && skid_valid_q)

endmodule
