`include "cu_assert.svh"

// Redirect arbitration and predictor restart. The back end, the micro-op
// queue's continuity check and predecode can each redirect; the oldest source
// wins and the others are dropped for the cycle. Everything is combinational in
// the redirect cycle: the named FTQ entry is read, its checkpoints are advanced
// over the resolved part of the block for the P0 restart, and the squash takes
// effect in every unit at the end of the cycle.
module cu_recovery
  import cu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // redirect sources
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

  logic                               sel_be;
  logic                               sel_cont;
  logic                               sel_early;
  logic                               any_redirect;
  resolve_t                           outcome;
  ftq_entry_t                         entry;
  logic       [         NumSlots-1:0] zero_bit;
  logic       [    BitCountWidth-1:0] zero_count;
  logic       [    BitCountWidth-1:0] bit_count;
  logic                               outcome_cond;
  logic       [ReturnOffsetWidth-1:0] return_offset;
  logic       [       VaddrWidth-1:0] insn_pc;
  logic       [       VaddrWidth-1:0] return_pc;
  logic                               target_canonical;

  // Arbitration, oldest source first
  assign sel_be = be_redirect_valid_i;
  assign sel_cont = cont_valid_i && !be_redirect_valid_i;
  assign sel_early = early_valid_i && !be_redirect_valid_i && !cont_valid_i;
  assign any_redirect = sel_be || sel_cont || sel_early;

  always_comb begin
    if (sel_be) begin
      ftq_rd_ptr_o = be_redirect_i.ptr;
    end else if (sel_cont) begin
      ftq_rd_ptr_o = cont_i.ptr;
    end else begin
      ftq_rd_ptr_o = early_i.ptr;
    end
  end

  assign entry = ftq_rd_entry_i;

  // Resolved outcome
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

  assign resolve_valid_o = sel_be || sel_early;
  assign resolve_ptr_o = sel_be ? be_redirect_i.ptr : early_i.ptr;
  assign resolve_o = outcome;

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

  assign outcome_cond = (outcome.br_type == BrCond);
  assign bit_count = zero_count + BitCountWidth'(outcome_cond);

  // Both adds run from the block start in parallel
  assign return_offset = ReturnOffsetWidth'({outcome.offset, 1'b0})
      + (outcome.rvc ? ReturnOffsetWidth'(ParcelBytes) : ReturnOffsetWidth'(InsnBytes));
  assign insn_pc = entry.start + VaddrWidth'({outcome.offset, 1'b0});
  assign return_pc = entry.start + VaddrWidth'(return_offset);

  assign target_canonical = (&be_redirect_i.target[Xlen-1:VaddrWidth-1])
      || !(|be_redirect_i.target[Xlen-1:VaddrWidth-1]);

  // Restart record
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
      restart_o.pc = sel_be ? be_redirect_i.target[VaddrWidth-1:0] : early_i.target;
      restart_o.noncanonical = sel_be && !target_canonical;

      restart_o.hist_upd.count = $bits(restart_o.hist_upd.count)'(bit_count);
      for (int unsigned b = 0; b < HistBits; b++) begin
        restart_o.hist_upd.bits[b] = outcome_cond && outcome.taken
            && (zero_count == BitCountWidth'(b));
      end
      restart_o.hist_upd.path_valid = outcome.taken && (outcome.br_type != BrNone);
      restart_o.hist_upd.path_pc = insn_pc;

      unique case (outcome.br_type)
        BrCall, BrIndCall: restart_o.ras_op = RasPush;
        BrRet:             restart_o.ras_op = RasPop;
        default:           restart_o.ras_op = RasNop;
      endcase
    end
  end

  assign restart_valid_o = any_redirect;

  // Squash
  always_comb begin
    squash_o.valid = any_redirect;
    squash_o.all   = sel_be;
    if (sel_be) begin
      squash_o.keep_ptr = be_redirect_i.ptr;
    end else if (sel_cont) begin
      squash_o.keep_ptr = ftq_dec(cont_i.ptr);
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
  `CU_ASSERT_KNOWN(RestartValidKnown, restart_valid_o)
  `CU_ASSERT_KNOWN(SquashValidKnown, squash_o.valid)
  `CU_ASSERT_KNOWN(ResolveValidKnown, resolve_valid_o)

  `CU_COVER(CoverBeOverCont, be_redirect_valid_i && cont_valid_i)
  `CU_COVER(CoverBeOverEarly, be_redirect_valid_i && early_valid_i)
  `CU_COVER(CoverContOverEarly, cont_valid_i && early_valid_i && !be_redirect_valid_i)
  `CU_COVER(CoverTwoHistBits, restart_valid_o && (bit_count == BitCountWidth'(HistBits)))
  `CU_COVER(CoverRestartPush, restart_valid_o && (restart_o.ras_op == RasPush))
  `CU_COVER(CoverRestartPop, restart_valid_o && (restart_o.ras_op == RasPop))

endmodule
