// Types and functions of the TAGE direction predictor
package cu_tage_pkg;

  import cu_pkg::*;

  localparam int unsigned TageHistLen[TageTables] = '{8, 16, 32, 64, 128, 256};
  localparam int unsigned TageTableWidth = $clog2(TageTables);
  localparam logic [TageCtrWidth-1:0] TageCtrMax = '1;
  localparam logic [TageCtrWidth-1:0] TageCtrMin = '0;
  localparam logic [TageCtrWidth-1:0] TageWeakTaken = TageCtrWidth'(1 << (TageCtrWidth - 1));
  localparam logic [TageCtrWidth-1:0] TageWeakNotTaken = TageWeakTaken - 1'b1;
  localparam logic [TageUsefulWidth-1:0] TageUsefulMax = '1;

  // use-alternate counter, alternate chosen for a new provider while the upper bit is set
  localparam int unsigned UseAltWidth = 4;
  localparam logic [UseAltWidth-1:0] UseAltReset = UseAltWidth'(1 << (UseAltWidth - 1));
  localparam logic [UseAltWidth-1:0] UseAltMax = '1;

  // useful counters are halved once every 2**AgeWidth allocation attempts
  localparam int unsigned AgeWidth = 13;

  typedef struct packed {
    logic [TageTagWidth-1:0]               tag;
    logic [NumSlots-1:0][TageCtrWidth-1:0] ctr;
  } tage_entry_t;

  typedef enum logic [1:0] {
    StateKeep  = 2'd0,
    // set valid and write the useful counter
    StateWrite = 2'd1,
    // decrement the useful counter, saturating at 0
    StateDec   = 2'd2
  } tage_state_op_e;

  // what a record in the update buffer leaves in the bimodal word, the
  // provider entry it trains and the entry it allocates
  typedef struct packed {
    logic                                  bim_valid;
    logic [BimIdxWidth-1:0]                bim_idx;
    logic [NumSlots-1:0][CtrWidth-1:0]     bim_ctr;
    logic [TageProviderWidth-1:0]          provider;
    // provider entry taken by another tag since the read, nothing written
    logic                                  dropped;
    logic [TageIdxWidth-1:0]               idx;
    logic [TageTagWidth-1:0]               tag;
    logic [NumSlots-1:0][TageCtrWidth-1:0] ctr;
    logic [TageUsefulWidth-1:0]            useful;
    logic                                  alloc;
    logic [TageTableWidth-1:0]             alloc_table;
    logic [TageIdxWidth-1:0]               alloc_idx;
    tage_entry_t                           alloc_entry;
  } tage_recent_t;

  // conditional slots a committed block executed, and their directions
  typedef struct packed {
    logic [NumSlots-1:0] trained;
    logic [NumSlots-1:0] taken;
  } slot_outcome_t;

  // what training one committed block does to the tagged tables
  typedef struct packed {
    logic                       provider_ram_we;
    tage_entry_t                provider_entry;
    logic                       provider_useful_we;
    logic [TageUsefulWidth-1:0] provider_useful;
    logic                       alloc_attempt;
    logic                       alloc;
    logic [TageTableWidth-1:0]  alloc_table;
    tage_entry_t                alloc_entry;
    logic [NumSlots-1:0]        use_alt_move;
    logic [NumSlots-1:0]        use_alt_up;
  } tage_train_t;

  // The hashes take the whole start and checkpoint and read only the bits they
  // need.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic [TageIdxWidth-1:0] tage_index(
      int unsigned t, logic [VaddrWidth-1:0] start, hist_ckpt_t hist);
    logic [2*TageIdxWidth-1:0] path_twice;
    logic [  TageIdxWidth-1:0] path_bits;
    // the path's low bits rotated left by the table number
    path_twice = {hist.path[TageIdxWidth-1:0], hist.path[TageIdxWidth-1:0]};
    path_bits  = TageIdxWidth'(path_twice >> (TageIdxWidth - t));
    return start[TageIdxWidth:1] ^ start[2*TageIdxWidth:TageIdxWidth+1] ^ hist.folds[t].idx ^
        path_bits;
  endfunction

  function automatic logic [TageTagWidth-1:0] tage_tag(int unsigned t, logic [VaddrWidth-1:0] start,
                                                       hist_ckpt_t hist);
    return start[TageTagWidth:1] ^ hist.folds[t].tag0 ^ TageTagWidth'({hist.folds[t].tag1, 1'b0});
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic ctr_weak(logic [TageCtrWidth-1:0] ctr);
    return (ctr == TageWeakTaken) || (ctr == TageWeakNotTaken);
  endfunction

  function automatic logic [TageCtrWidth-1:0] ctr_step(logic [TageCtrWidth-1:0] ctr, logic taken);
    if (taken && (ctr != TageCtrMax)) begin
      return ctr + 1'b1;
    end else if (!taken && (ctr != TageCtrMin)) begin
      return ctr - 1'b1;
    end
    return ctr;
  endfunction

  function automatic logic [UseAltWidth-1:0] use_alt_update(
      logic [UseAltWidth-1:0] count, logic [NumSlots-1:0] move, logic [NumSlots-1:0] up);
    logic [UseAltWidth-1:0] result;
    result = count;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (move[s] && up[s] && (result != UseAltMax)) begin
        result = result + 1'b1;
      end else if (move[s] && !up[s] && (result != '0)) begin
        result = result - 1'b1;
      end
    end
    return result;
  endfunction

  // The training record carries the whole FTQ entry, of which only the slots,
  // the prediction metadata and the resolve record matter here.
  /* verilator lint_off UNUSEDSIGNAL */

  // A slot is trained when it holds a conditional branch that the block
  // executed: the resolved direction when the resolve record names it, nothing
  // when the record lies before it or the slot sits behind the predicted-taken
  // slot, and otherwise the predicted direction, which was right.
  function automatic slot_outcome_t slot_outcome(ftq_entry_t entry);
    slot_outcome_t outcome;
    logic          executed;
    logic          is_cond;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      is_cond = entry.slots[s].valid && (entry.slots[s].br_type == BrCond) &&
          !(entry.resolve.valid && entry.resolve.false_slot[s]);
      executed = !(entry.taken && (32'(entry.taken_slot) < s));
      outcome.taken[s] = entry.meta.cond_pred[s];
      if (entry.resolve.valid) begin
        if (entry.slots[s].offset == entry.resolve.offset) begin
          // a trap or a non-branch at the slot's offset executed no branch
          executed = (entry.resolve.br_type == BrCond);
          outcome.taken[s] = entry.resolve.taken;
        end else if (entry.slots[s].offset > entry.resolve.offset) begin
          executed = 1'b0;
        end
      end
      outcome.trained[s] = is_cond && executed;
    end
    return outcome;
  endfunction

  function automatic tage_train_t tage_train(ftq_entry_t entry,
                                             logic [TageTables-1:0][TageTagWidth-1:0] tags);
    tage_train_t                                           result;
    tage_meta_t                                            meta;
    slot_outcome_t                                         outcome;
    logic                                                  has_provider;
    logic          [ TageTableWidth-1:0]                   provider_table;
    logic          [       NumSlots-1:0][TageCtrWidth-1:0] ctr;
    logic          [TageUsefulWidth-1:0]                   useful;
    logic                                                  provider_taken;
    logic                                                  provider_new;
    logic                                                  good;
    logic                                                  bad;
    logic                                                  mispredict;
    logic                                                  provider_wrong;
    logic                                                  found;

    meta           = entry.meta.tage;
    outcome        = slot_outcome(entry);
    has_provider   = (meta.provider != '0);
    provider_table = TageTableWidth'(meta.provider - 1'b1);
    result         = '0;

    // provider counters, usefulness and the use-alternate counter
    ctr            = meta.provider_ctr;
    good           = 1'b0;
    bad            = 1'b0;
    mispredict     = 1'b0;
    provider_wrong = 1'b0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      provider_taken = meta.provider_ctr[s][TageCtrWidth-1];
      provider_new   = ctr_weak(meta.provider_ctr[s]) && (meta.provider_useful == '0);
      if (outcome.trained[s]) begin
        if (outcome.taken[s] != entry.meta.cond_pred[s]) begin
          mispredict     = 1'b1;
          provider_wrong = !has_provider || (provider_taken != outcome.taken[s]);
        end
        if (has_provider) begin
          ctr[s] = ctr_step(ctr[s], outcome.taken[s]);
          if (provider_taken != meta.alt_taken[s]) begin
            good = good || (provider_taken == outcome.taken[s]);
            bad  = bad || (provider_taken != outcome.taken[s]);
            if (provider_new) begin
              result.use_alt_move[s] = 1'b1;
              result.use_alt_up[s]   = (meta.alt_taken[s] == outcome.taken[s]);
            end
          end
        end
      end
    end

    useful = meta.provider_useful;
    if (bad && (useful != '0)) begin
      useful = useful - 1'b1;
    end else if (good && !bad && (useful != TageUsefulMax)) begin
      useful = useful + 1'b1;
    end

    result.provider_ram_we    = has_provider && (ctr != meta.provider_ctr);
    result.provider_entry.tag = tags[provider_table];
    result.provider_entry.ctr = ctr;
    result.provider_useful_we = has_provider && (useful != meta.provider_useful);
    result.provider_useful    = useful;

    // allocation in the shortest free table above the provider
    result.alloc_attempt = mispredict && provider_wrong &&
        (32'(meta.provider) < TageTables);
    found = 1'b0;
    for (int t = TageTables - 1; t >= 0; t--) begin
      if ((32'(t) >= 32'(meta.provider)) && meta.free[t]) begin
        found              = 1'b1;
        result.alloc_table = TageTableWidth'(t);
      end
    end
    result.alloc = result.alloc_attempt && found;
    result.alloc_entry.tag = tags[result.alloc_table];
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (outcome.trained[s]) begin
        result.alloc_entry.ctr[s] = outcome.taken[s] ? TageWeakTaken : TageWeakNotTaken;
      end else begin
        result.alloc_entry.ctr[s] = entry.meta.cond_pred[s] ? TageWeakTaken : TageWeakNotTaken;
      end
    end
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
