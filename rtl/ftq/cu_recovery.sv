`include "cu_assert.svh"

// Redirect arbitration and predictor restart. The back end, the micro-op
// queue's continuity check and predecode can each redirect. Every source
// reaches us from a register: the top level registers the back-end port,
// predecode's early redirect is registered on its way here, and we register
// the continuity redirect ourselves. So the arbitration, the squash and the FTQ
// read address all come from flops. The oldest source wins; a loser always
// names a block that the winner squashes, so it is simply dropped. In the
// cycle a redirect takes effect the named FTQ entry is read, its checkpoints are
// advanced over the resolved part of the block for the P0 restart, and the
// squash takes effect in every unit at the end of the cycle.
module cu_recovery
  import cu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // redirect sources: the back end and the early redirect come from registers
    input logic            be_redirect_valid_i,
    input redirect_t       be_redirect_i,
    input logic            early_valid_i,
    input early_redirect_t early_i,
    input logic            cont_valid_i,
    input cont_redirect_t  cont_i,

    // FTQ read and write
    output ftq_ptr_t   ftq_rd_ptr_o,
    input  ftq_entry_t ftq_rd_entry_i,
    output logic       resolve_valid_o,
    output ftq_ptr_t   resolve_ptr_o,
    output resolve_t   resolve_o,

    // squash and restart
    output squash_t  squash_o,
    output logic     restart_valid_o,
    output restart_t restart_o,

    // side effects of a back-end redirect
    output logic    fencei_o,
    output logic    sfence_valid_o,
    output sfence_t sfence_o,
    output logic    priv_valid_o,
    output priv_e   priv_o,

    // events
    output logic ev_redirect_o,
    output logic ev_early_o
);

  localparam int unsigned InsnBytes = 2 * ParcelBytes;
  localparam int unsigned ReturnOffsetWidth = BlockOffsetWidth + 2;
  localparam int unsigned HistBits = $bits(restart_o.hist_upd.bits);
  localparam int unsigned BitCountWidth = $clog2(NumSlots + 2);
  // Both offsets from the block start are below 64 bytes, so the low six bits of
  // the start carry into the rest at most once.
  localparam int unsigned LowWidth = 6;

  // ---------------------------------------------------------------------------
  // Continuity register
  // ---------------------------------------------------------------------------
  // The queue raises the continuity redirect from its allocation compare, late
  // in the cycle, and keeps raising it while the refused block waits in S2. We
  // take it one cycle later. A raise for a block that this cycle's squash drops
  // is not taken, which also drops the repeat raised while our own registered
  // redirect for that block takes effect.
  logic           cont_q_valid;
  cont_redirect_t cont_q;
  logic           cont_load;

  assign cont_load = cont_valid_i && !(squash_o.valid && (squash_o.all || ftq_younger(
      cont_i.ptr, squash_o.keep_ptr
  )));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cont_q_valid <= 1'b0;
    end else begin
      cont_q_valid <= cont_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cont_load) begin
      cont_q <= cont_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Arbitration, oldest source first
  // ---------------------------------------------------------------------------
  // A back-end redirect names a delivered micro-op, so it is older than any
  // block still in predecode or allocation. The continuity redirect drops its
  // own block and the early redirect keeps its block, so on the same block the
  // continuity redirect is the older one.
  logic sel_be;
  logic sel_cont;
  logic sel_early;
  logic cont_first;
  logic any_redirect;

  assign cont_first = cont_q_valid && (!early_valid_i || !ftq_younger(cont_q.ptr, early_i.ptr));
  assign sel_be = be_redirect_valid_i;
  assign sel_cont = !be_redirect_valid_i && cont_first;
  assign sel_early = !be_redirect_valid_i && early_valid_i && !cont_first;
  assign any_redirect = be_redirect_valid_i || cont_q_valid || early_valid_i;

  always_comb begin
    if (be_redirect_valid_i) begin
      ftq_rd_ptr_o = be_redirect_i.ptr;
    end else if (cont_first) begin
      ftq_rd_ptr_o = cont_q.ptr;
    end else begin
      ftq_rd_ptr_o = early_i.ptr;
    end
  end

  // ---------------------------------------------------------------------------
  // Resolved outcome, from the registered redirect alone
  // ---------------------------------------------------------------------------
  resolve_t                         outcome;
  logic                             outcome_cond;
  logic     [ReturnOffsetWidth-1:0] return_offset;
  logic                             target_canonical;
  ras_op_e                          outcome_ras_op;
  logic     [       VaddrWidth-1:0] outcome_pc;

  always_comb begin
    outcome.valid = 1'b1;
    if (sel_be) begin
      outcome.offset     = be_redirect_i.offset;
      outcome.br_type    = be_redirect_i.br_type;
      outcome.rvc        = be_redirect_i.rvc;
      outcome.taken      = be_redirect_i.taken;
      outcome.target     = be_redirect_i.target[VaddrWidth-1:0];
      outcome.false_slot = '0;
    end else begin
      outcome.offset     = early_i.offset;
      outcome.br_type    = early_i.br_type;
      outcome.rvc        = early_i.rvc;
      outcome.taken      = early_i.taken;
      outcome.target     = early_i.target;
      outcome.false_slot = early_i.false_slot;
    end
  end

  assign outcome_cond = (outcome.br_type == BrCond);
  // the resolving instruction's end, 2k plus its size, for a call's return address
  assign return_offset = ReturnOffsetWidth'({outcome.offset, 1'b0})
      + (outcome.rvc ? ReturnOffsetWidth'(ParcelBytes) : ReturnOffsetWidth'(InsnBytes));
  assign target_canonical = (&be_redirect_i.target[Xlen-1:VaddrWidth-1])
      || !(|be_redirect_i.target[Xlen-1:VaddrWidth-1]);
  assign outcome_pc = sel_be ? be_redirect_i.target[VaddrWidth-1:0] : early_i.target;

  always_comb begin
    unique case (outcome.br_type)
      BrCall, BrIndCall: outcome_ras_op = RasPush;
      BrRet:             outcome_ras_op = RasPop;
      default:           outcome_ras_op = RasNop;
    endcase
  end

  assign resolve_valid_o = sel_be || sel_early;
  assign resolve_ptr_o = sel_be ? be_redirect_i.ptr : early_i.ptr;
  assign resolve_o = outcome;

  // ---------------------------------------------------------------------------
  // Restart record, after the FTQ read
  // ---------------------------------------------------------------------------
  ftq_entry_t                     entry;
  logic       [     NumSlots-1:0] zero_bit;
  logic       [BitCountWidth-1:0] zero_count;
  logic       [BitCountWidth-1:0] bit_count;
  logic       [   VaddrWidth-1:0] insn_pc;
  logic       [   VaddrWidth-1:0] return_pc;

  assign entry = ftq_rd_entry_i;

  // The adds after the read are six bits wide; the upper part of the start is
  // incremented in parallel and picked by each add's carry.
  function automatic logic [VaddrWidth-1:0] add_low(
      logic [VaddrWidth-1:0] base, logic [VaddrWidth-1:LowWidth] up_inc, logic [LowWidth-1:0] off);
    logic [LowWidth:0] low;
    low = {1'b0, base[LowWidth-1:0]} + {1'b0, off};
    return {(low[LowWidth] ? up_inc : base[VaddrWidth-1:LowWidth]), low[LowWidth-1:0]};
  endfunction

  logic [VaddrWidth-1:LowWidth] start_up_inc;
  assign start_up_inc = entry.start[VaddrWidth-1:LowWidth] + 1'b1;
  assign insn_pc = add_low(entry.start, start_up_inc, LowWidth'({outcome.offset, 1'b0}));
  assign return_pc = add_low(entry.start, start_up_inc, LowWidth'(return_offset));

  // History bits up to the resolving instruction
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      zero_bit[s] = entry.slots[s].valid && (entry.slots[s].br_type == BrCond)
          && (entry.slots[s].offset < outcome.offset) && !outcome.false_slot[s];
    end
    zero_count = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      zero_count = zero_count + BitCountWidth'(zero_bit[s]);
    end
  end

  assign bit_count = zero_count + BitCountWidth'(outcome_cond);

  always_comb begin
    restart_o.hist          = entry.hist;
    restart_o.ras           = entry.ras;
    restart_o.hist_upd      = '0;
    restart_o.ras_op        = RasNop;
    restart_o.ras_push_addr = return_pc;
    restart_o.noncanonical  = 1'b0;

    if (sel_cont) begin
      restart_o.pc = entry.start;
    end else begin
      restart_o.pc = outcome_pc;
      restart_o.noncanonical = sel_be && !target_canonical;

      restart_o.hist_upd.count = $bits(restart_o.hist_upd.count)'(bit_count);
      for (int unsigned b = 0; b < HistBits; b++) begin
        restart_o.hist_upd.bits[b] = outcome_cond && outcome.taken
            && (zero_count == BitCountWidth'(b));
      end
      restart_o.hist_upd.path_valid = outcome.taken && (outcome.br_type != BrNone);
      restart_o.hist_upd.path_pc = insn_pc;
      restart_o.ras_op = outcome_ras_op;
    end
  end

  assign restart_valid_o = any_redirect;

  // ---------------------------------------------------------------------------
  // Squash
  // ---------------------------------------------------------------------------
  always_comb begin
    squash_o.valid = any_redirect;
    squash_o.all   = sel_be;
    if (sel_be) begin
      squash_o.keep_ptr = be_redirect_i.ptr;
    end else if (sel_cont) begin
      squash_o.keep_ptr = ftq_dec(cont_q.ptr);
    end else begin
      squash_o.keep_ptr = early_i.ptr;
    end
  end

  // Back-end side effects
  assign fencei_o = sel_be && (be_redirect_i.cause == CauseFenceI);
  assign sfence_valid_o = sel_be && (be_redirect_i.cause == CauseSfenceVma);
  assign sfence_o.vaddr = be_redirect_i.sfence_vaddr;
  assign sfence_o.vaddr_valid = be_redirect_i.sfence_vaddr_valid;
  assign sfence_o.asid = be_redirect_i.sfence_asid;
  assign sfence_o.asid_valid = be_redirect_i.sfence_asid_valid;
  assign priv_valid_o = sel_be && be_redirect_i.priv_valid;
  assign priv_o = be_redirect_i.priv;

  assign ev_redirect_o = any_redirect;
  assign ev_early_o = sel_early;

  // only the checkpoints, start and slots of the named entry are needed here
  logic unused_entry;
  assign unused_entry = ^{entry.len, entry.taken, entry.taken_slot, entry.target, entry.trans,
                          entry.meta, entry.resolve, early_i.len};

  // Assertions
  `CU_ASSERT_ONEHOT0(OneRedirect, {sel_be, sel_cont, sel_early})
  `CU_ASSERT(HistUpdFits,
             (restart_valid_o && !sel_cont) |-> (bit_count <= BitCountWidth'(HistBits)))
  `CU_ASSERT(OffsetInBlock,
             (restart_valid_o && !sel_cont) |-> ({1'b0, outcome.offset} < ftq_rd_entry_i.len))
  `CU_ASSERT(
      ReadsWinner,
      restart_valid_o |-> (ftq_rd_ptr_o == (sel_be ? be_redirect_i.ptr : sel_cont ? cont_q.ptr : early_i.ptr)))
  `CU_ASSERT(ReturnPcAdds,
             restart_valid_o |-> (return_pc == entry.start + VaddrWidth'(return_offset)))
  `CU_ASSERT(InsnPcAdds,
             restart_valid_o |-> (insn_pc == entry.start + VaddrWidth'({outcome.offset, 1'b0})))
  `CU_ASSERT_KNOWN(RestartValidKnown, restart_valid_o)
  `CU_ASSERT_KNOWN(SquashValidKnown, squash_o.valid)
  `CU_ASSERT_KNOWN(ResolveValidKnown, resolve_valid_o)
  `CU_ASSERT_KNOWN(ContValidKnown, cont_q_valid)

  `CU_COVER(CoverBeOverCont, be_redirect_valid_i && cont_q_valid)
  `CU_COVER(CoverBeOverEarly, be_redirect_valid_i && early_valid_i)
  `CU_COVER(CoverContOverEarly, cont_q_valid && early_valid_i && !be_redirect_valid_i)
  `CU_COVER(CoverContRepeatDropped, cont_valid_i && !cont_load)
  `CU_COVER(CoverTwoHistBits, restart_valid_o && (bit_count == BitCountWidth'(HistBits)))
  `CU_COVER(CoverRestartPush, restart_valid_o && (restart_o.ras_op == RasPush))
  `CU_COVER(CoverRestartPop, restart_valid_o && (restart_o.ras_op == RasPop))

endmodule
