`include "cu_assert.svh"

// TAGE direction predictor: the bimodal base, six tagged tables and the
// speculative history that indexes them. All tables are read when P1 fires,
// with indices and tags hashed from the block start and the history before the
// block. At P2 the tags are compared on the RAM output, the longest hit becomes
// the provider and the next one the alternate, and the result is registered
// for P3. Training checks each committed block one cycle before the update
// buffer decides on it and registers the answer, judged against what the last
// records entering the buffer leave in the arrays rather than against the
// stale values read at prediction. A provider entry that another tag has
// taken since the read is left alone.
module cu_tage
  import cu_pkg::*;
  import cu_tage_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  p1_valid_i,
    input logic [VaddrWidth-1:0] p1_pc_i,
    input logic                  p1_fire_i,
    input logic                  p2_fire_i,
    input logic                  flush_i,

    input logic      spec_valid_i,
    input hist_upd_t spec_i,

    input logic       repair_valid_i,
    input hist_ckpt_t repair_ckpt_i,
    input hist_upd_t  repair_upd_i,

    input logic       restart_valid_i,
    input hist_ckpt_t restart_ckpt_i,
    input hist_upd_t  restart_upd_i,

    output hist_ckpt_t ckpt_o,

    output logic       [NumSlots-1:0]               p3_taken_o,
    output logic       [NumSlots-1:0][CtrWidth-1:0] p3_ctr_o,
    output tage_meta_t                              p3_meta_o,

    input  train_t     chk_i,
    input  logic       chk_load_i,
    input  logic       chk_push_i,
    output logic       chk_change_o,
    output pred_meta_t chk_meta_o,
    input  logic       wr_valid_i,
    input  train_t     wr_i
);

  // ---------------------------------------------------------------------------
  // History and base
  // ---------------------------------------------------------------------------
  hist_ckpt_t                              hist;
  logic       [NumSlots-1:0][CtrWidth-1:0] bim_p2_ctr;
  logic                                    bim_chk_change;
  logic       [NumSlots-1:0][CtrWidth-1:0] bim_chk_word;
  train_t                                  chk;

  cu_ghist u_ghist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .spec_valid_i   (spec_valid_i),
      .spec_i         (spec_i),
      .repair_valid_i (repair_valid_i),
      .repair_ckpt_i  (repair_ckpt_i),
      .repair_upd_i   (repair_upd_i),
      .restart_valid_i(restart_valid_i),
      .restart_ckpt_i (restart_ckpt_i),
      .restart_upd_i  (restart_upd_i),
      .ckpt_o         (hist)
  );

  assign ckpt_o = hist;

  cu_bim u_bim (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .p1_pc_i     (p1_pc_i),
      .p1_fire_i   (p1_fire_i),
      .p2_ctr_o    (bim_p2_ctr),
      .chk_i       (chk),
      .chk_change_o(bim_chk_change),
      .chk_word_o  (bim_chk_word),
      .wr_valid_i  (wr_valid_i),
      .wr_i        (wr_i)
  );

  // ---------------------------------------------------------------------------
  // Recent training results
  // ---------------------------------------------------------------------------
  // Every block of a loop that is in flight read the same counters before the
  // first of them was trained, so each would write the same step again. We
  // keep what the last records that entered the update buffer leave in the
  // bimodal word, the provider entry and the allocated entry, and train a
  // block from the youngest of them that wrote the same word or entry. The
  // ring is as deep as the buffer, so it covers every record still waiting for
  // its write, and the buffer writes them in the order they came.
  //
  // When that youngest record left another tag in the block's provider entry,
  // the entry was taken after the block read it. We then drop the block's
  // provider and useful writes, because they would put the old tag back over
  // the new owner. The ring slot remembers the drop for the write.
  //
  // The check runs on the record entering the training stage (chk_i) and its
  // answer is held for the stage. The record leaving the stage in the same
  // cycle only reaches the ring at the clock edge, so it takes part as a ninth,
  // youngest entry, and the ring entry it overwrites is left out.
  localparam int unsigned RecentEntries = cu_pred_pkg::UpdEntries;
  localparam int unsigned RecentIdxWidth = $clog2(RecentEntries);
  localparam int unsigned Candidates = RecentEntries + 1;
  localparam int unsigned HeldCandidate = RecentEntries;

  tage_recent_t [ RecentEntries-1:0]                   recent_q;
  logic         [ RecentEntries-1:0]                   recent_valid_q;
  // pointers carry a lap bit, so a full ring differs from an empty one
  logic         [  RecentIdxWidth:0]                   recent_tail_q;
  logic         [  RecentIdxWidth:0]                   recent_head_q;
  logic         [RecentIdxWidth-1:0]                   tail_idx;
  logic         [RecentIdxWidth-1:0]                   head_idx;
  logic         [   BimIdxWidth-1:0]                   chk_bim_idx;
  logic         [    TageTables-1:0][TageIdxWidth-1:0] chk_idx;
  logic         [    TageTables-1:0][TageTagWidth-1:0] chk_tags;
  logic                                                chk_has_provider;
  logic         [TageTableWidth-1:0]                   chk_table;
  logic         [  TageIdxWidth-1:0]                   chk_entry_idx;
  logic         [  TageTagWidth-1:0]                   chk_entry_tag;
  tage_recent_t                                        chk_recent;

  // held answer of the record in the training stage
  logic                                                held_valid_q;
  logic                                                held_change_q;
  logic         [      NumSlots-1:0]                   held_alt_move_q;
  logic         [      NumSlots-1:0]                   held_alt_up_q;
  pred_meta_t                                          held_meta_q;
  tage_recent_t                                        held_recent_q;
  logic                                                held_leaves;

  assign tail_idx = recent_tail_q[RecentIdxWidth-1:0];
  assign head_idx = recent_head_q[RecentIdxWidth-1:0];
  assign held_leaves = chk_push_i && chk_change_o;

  for (genvar t = 0; t < TageTables; t++) begin : g_chk_hash
    assign chk_tags[t] = tage_tag(t, chk_i.entry.start, chk_i.entry.hist);
    assign chk_idx[t]  = tage_index(t, chk_i.entry.start, chk_i.entry.hist);
  end

  assign chk_bim_idx = chk_i.entry.start[BimIdxWidth:1];
  assign chk_has_provider = (chk_i.entry.meta.tage.provider != '0);
  assign chk_table = chk_has_provider ? TageTableWidth'(chk_i.entry.meta.tage.provider - 1'b1) : '0;
  assign chk_entry_idx = chk_idx[chk_table];
  assign chk_entry_tag = chk_tags[chk_table];

  // ring entries and the leaving record
  tage_recent_t [Candidates-1:0] cand;
  logic         [Candidates-1:0] cand_valid;

  always_comb begin
    for (int unsigned e = 0; e < RecentEntries; e++) begin
      cand[e] = recent_q[e];
      cand_valid[e] = recent_valid_q[e] && !(held_leaves && (tail_idx == RecentIdxWidth'(e)));
    end
    cand[HeldCandidate]       = held_recent_q;
    cand_valid[HeldCandidate] = held_leaves;
  end

  // Slot order by age depends only on the tail register, so it is ready
  // before the compares and the pick below is a flat AND-OR.
  logic [Candidates-1:0][Candidates-1:0] recent_younger;

  always_comb begin
    logic [RecentIdxWidth-1:0] age_of[RecentEntries];
    for (int unsigned e = 0; e < RecentEntries; e++) begin
      age_of[e] = tail_idx - RecentIdxWidth'(e) - 1'b1;
    end
    recent_younger = '0;
    for (int unsigned e = 0; e < RecentEntries; e++) begin
      for (int unsigned o = 0; o < RecentEntries; o++) begin
        recent_younger[e][o] = (age_of[o] < age_of[e]);
      end
      recent_younger[e][HeldCandidate] = 1'b1;
    end
  end

  // entries that wrote the block's word or provider entry
  logic [Candidates-1:0]                                        bim_match;
  logic [Candidates-1:0]                                        entry_match;
  logic [Candidates-1:0]                                        entry_alloc;
  logic [Candidates-1:0]                                        entry_same;
  logic [Candidates-1:0][       NumSlots-1:0][TageCtrWidth-1:0] entry_ctr;
  logic [Candidates-1:0][TageUsefulWidth-1:0]                   entry_useful;

  for (genvar e = 0; e < Candidates; e++) begin : g_recent_match
    logic provider_match;
    logic alloc_match;

    assign provider_match = chk_has_provider && !cand[e].dropped &&
        (cand[e].provider == chk_i.entry.meta.tage.provider) && (cand[e].idx == chk_entry_idx);
    assign alloc_match = chk_has_provider && cand[e].alloc &&
        (cand[e].alloc_table == chk_table) && (cand[e].alloc_idx == chk_entry_idx);

    assign bim_match[e] = cand_valid[e] && cand[e].bim_valid && (cand[e].bim_idx == chk_bim_idx);
    assign entry_match[e] = cand_valid[e] && (provider_match || alloc_match);
    assign entry_alloc[e] = alloc_match;
    assign entry_same[e] = alloc_match ? (cand[e].alloc_entry.tag == chk_entry_tag) :
        (cand[e].tag == chk_entry_tag);
    assign entry_ctr[e] = alloc_match ? cand[e].alloc_entry.ctr : cand[e].ctr;
    assign entry_useful[e] = alloc_match ? '0 : cand[e].useful;
  end

  // youngest match wins
  logic [     Candidates-1:0]                   bim_pick;
  logic [     Candidates-1:0]                   entry_pick;
  logic [       NumSlots-1:0][    CtrWidth-1:0] bim_recent_ctr;
  logic [       NumSlots-1:0][TageCtrWidth-1:0] entry_recent_ctr;
  logic [TageUsefulWidth-1:0]                   entry_recent_useful;
  logic                                         chk_merge;
  logic                                         chk_stale;

  always_comb begin
    bim_recent_ctr      = '0;
    entry_recent_ctr    = '0;
    entry_recent_useful = '0;
    for (int unsigned e = 0; e < Candidates; e++) begin
      bim_pick[e]   = bim_match[e] && ((bim_match & recent_younger[e]) == '0);
      entry_pick[e] = entry_match[e] && ((entry_match & recent_younger[e]) == '0);
      if (bim_pick[e]) begin
        bim_recent_ctr |= cand[e].bim_ctr;
      end
      if (entry_pick[e]) begin
        entry_recent_ctr |= entry_ctr[e];
        entry_recent_useful |= entry_useful[e];
      end
    end
  end

  assign chk_merge = ((entry_pick & entry_same) != '0);
  assign chk_stale = ((entry_pick & ~entry_same) != '0);

  always_comb begin
    chk = chk_i;
    if (bim_pick != '0) begin
      chk.entry.meta.bim_ctr = bim_recent_ctr;
    end
    if (chk_merge) begin
      chk.entry.meta.tage.provider_ctr    = entry_recent_ctr;
      chk.entry.meta.tage.provider_useful = entry_recent_useful;
    end
  end

  // ---------------------------------------------------------------------------
  // Training decisions
  // ---------------------------------------------------------------------------
  logic        [ TageTables-1:0][TageTagWidth-1:0] wr_tags;
  logic        [ TageTables-1:0][TageIdxWidth-1:0] wr_idx;
  // the check reads only what tells whether anything changes
  /* verilator lint_off UNUSEDSIGNAL */
  tage_train_t                                     chk_train;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            chk_provider_we;
  logic                                            chk_useful_we;
  logic                                            chk_change_array;
  tage_train_t                                     wr_train;
  logic                                            wr_dropped;
  logic                                            wr_provider_we;
  logic                                            wr_useful_we;
  logic        [UseAltWidth-1:0]                   use_alt_q;
  logic        [UseAltWidth-1:0]                   held_use_alt;
  logic        [   AgeWidth-1:0]                   age_count_q;
  logic                                            age;

  for (genvar t = 0; t < TageTables; t++) begin : g_train_hash
    assign wr_tags[t] = tage_tag(t, wr_i.entry.start, wr_i.entry.hist);
    assign wr_idx[t]  = tage_index(t, wr_i.entry.start, wr_i.entry.hist);
  end

  assign chk_train = tage_train(chk.entry, chk_tags);
  assign wr_train = tage_train(wr_i.entry, wr_tags);

  assign chk_provider_we = chk_train.provider_ram_we && !chk_stale;
  assign chk_useful_we = chk_train.provider_useful_we && !chk_stale;
  assign chk_change_array = bim_chk_change || chk_provider_we || chk_useful_we ||
      chk_train.alloc_attempt;

  // The use-alternate counter moves with every write, so its part of the
  // answer is taken from the counter of the cycle the record leaves in.
  assign held_use_alt = use_alt_update(use_alt_q, held_alt_move_q, held_alt_up_q);
  assign chk_change_o = held_valid_q && (held_change_q || (held_use_alt != use_alt_q));
  assign chk_meta_o = held_meta_q;

  // the buffer writes its records in ring order
  assign wr_dropped = recent_q[head_idx].dropped;
  assign wr_provider_we = wr_train.provider_ram_we && !wr_dropped;
  assign wr_useful_we = wr_train.provider_useful_we && !wr_dropped;

  assign age = wr_valid_i && wr_train.alloc_attempt && (age_count_q == '1);

  always_comb begin
    chk_recent             = '0;
    chk_recent.bim_valid   = !chk_has_provider;
    chk_recent.bim_idx     = chk_bim_idx;
    chk_recent.bim_ctr     = bim_chk_word;
    chk_recent.provider    = chk.entry.meta.tage.provider;
    chk_recent.dropped     = chk_stale;
    chk_recent.idx         = chk_entry_idx;
    chk_recent.tag         = chk_entry_tag;
    chk_recent.ctr         = chk_train.provider_entry.ctr;
    chk_recent.useful      = chk_train.provider_useful;
    chk_recent.alloc       = chk_train.alloc;
    chk_recent.alloc_table = chk_train.alloc_table;
    chk_recent.alloc_idx   = chk_idx[chk_train.alloc_table];
    chk_recent.alloc_entry = chk_train.alloc_entry;
  end

  // held answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q    <= 1'b0;
      held_change_q   <= 1'b0;
      held_alt_move_q <= '0;
      held_alt_up_q   <= '0;
    end else if (chk_load_i) begin
      held_valid_q    <= 1'b1;
      held_change_q   <= chk_change_array;
      held_alt_move_q <= chk_train.use_alt_move;
      held_alt_up_q   <= chk_train.use_alt_up;
    end else if (chk_push_i) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_load_i) begin
      held_meta_q   <= chk.entry.meta;
      held_recent_q <= chk_recent;
    end
  end

  // ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
      recent_tail_q  <= '0;
      recent_head_q  <= '0;
    end else begin
      if (held_leaves) begin
        recent_valid_q[tail_idx] <= 1'b1;
        recent_tail_q            <= recent_tail_q + 1'b1;
      end
      if (wr_valid_i) begin
        recent_head_q <= recent_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (held_leaves) begin
      recent_q[tail_idx] <= held_recent_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_alt_q   <= UseAltReset;
      age_count_q <= '0;
    end else if (wr_valid_i) begin
      use_alt_q <= use_alt_update(use_alt_q, wr_train.use_alt_move, wr_train.use_alt_up);
      if (wr_train.alloc_attempt) begin
        age_count_q <= age_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tagged tables
  // ---------------------------------------------------------------------------
  tage_entry_t    [TageTables-1:0]                      p2_entry;
  logic           [TageTables-1:0]                      p2_valid;
  logic           [TageTables-1:0][TageUsefulWidth-1:0] p2_useful;
  logic           [TageTables-1:0][   TageTagWidth-1:0] p2_tag_q;
  logic           [TageTables-1:0]                      wr_ram;
  tage_entry_t    [TageTables-1:0]                      wr_entry;
  tage_state_op_e [TageTables-1:0]                      wr_state_op;
  logic           [TageTables-1:0][TageUsefulWidth-1:0] wr_useful;

  for (genvar t = 0; t < TageTables; t++) begin : g_table
    logic is_provider;
    logic is_alloc;
    logic is_longer;

    assign is_provider = (32'(wr_i.entry.meta.tage.provider) == t + 1);
    assign is_alloc = wr_train.alloc && (32'(wr_train.alloc_table) == t);
    assign is_longer = (32'(wr_i.entry.meta.tage.provider) <= t);

    always_comb begin
      wr_ram[t] = wr_valid_i && ((is_provider && wr_provider_we) || is_alloc);
      wr_entry[t] = is_alloc ? wr_train.alloc_entry : wr_train.provider_entry;
      wr_state_op[t] = StateKeep;
      wr_useful[t] = '0;
      if (wr_valid_i) begin
        if (is_alloc) begin
          wr_state_op[t] = StateWrite;
        end else if (is_provider && wr_useful_we) begin
          wr_state_op[t] = StateWrite;
          wr_useful[t]   = wr_train.provider_useful;
        end else if (wr_train.alloc_attempt && !wr_train.alloc && is_longer) begin
          wr_state_op[t] = StateDec;
        end
      end
    end

    cu_tage_table u_table (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .rd_req_i     (p1_valid_i),
        .rd_fire_i    (p1_fire_i),
        .rd_idx_i     (tage_index(t, p1_pc_i, hist)),
        .p2_entry_o   (p2_entry[t]),
        .p2_valid_o   (p2_valid[t]),
        .p2_useful_o  (p2_useful[t]),
        .wr_ram_i     (wr_ram[t]),
        .wr_state_op_i(wr_state_op[t]),
        .wr_idx_i     (wr_idx[t]),
        .wr_entry_i   (wr_entry[t]),
        .wr_useful_i  (wr_useful[t]),
        .age_i        (age)
    );

    always_ff @(posedge clk_i) begin
      if (p1_fire_i) begin
        p2_tag_q[t] <= tage_tag(t, p1_pc_i, hist);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // P2: tag compare, provider and alternate
  // ---------------------------------------------------------------------------
  logic       [    TageTables-1:0] hit;
  logic                            provider_found;
  logic                            alt_found;
  logic       [TageTableWidth-1:0] provider_table;
  logic       [TageTableWidth-1:0] alt_table;
  logic       [      NumSlots-1:0] p2_taken;
  logic       [      NumSlots-1:0] p2_alt_used;
  tage_meta_t                      p2_meta;

  always_comb begin
    provider_found = 1'b0;
    alt_found      = 1'b0;
    provider_table = '0;
    alt_table      = '0;
    for (int unsigned t = 0; t < TageTables; t++) begin
      hit[t] = p2_valid[t] && (p2_entry[t].tag == p2_tag_q[t]);
      if (hit[t]) begin
        alt_found      = provider_found;
        alt_table      = provider_table;
        provider_found = 1'b1;
        provider_table = TageTableWidth'(t);
      end
    end
  end

  always_comb begin
    logic [TageCtrWidth-1:0] provider_ctr;
    logic                    provider_new;
    logic                    base_taken;

    p2_meta.provider        = provider_found ? TageProviderWidth'(provider_table) + 1'b1 : '0;
    p2_meta.provider_useful = provider_found ? p2_useful[provider_table] : '0;
    for (int unsigned t = 0; t < TageTables; t++) begin
      p2_meta.free[t] = !p2_valid[t] || (p2_useful[t] == '0);
    end
    for (int unsigned s = 0; s < NumSlots; s++) begin
      base_taken = bim_p2_ctr[s][CtrWidth-1];
      provider_ctr = p2_entry[provider_table].ctr[s];
      provider_new = ctr_weak(provider_ctr) && (p2_useful[provider_table] == '0);
      p2_meta.alt_taken[s] = alt_found ? p2_entry[alt_table].ctr[s][TageCtrWidth-1] : base_taken;
      p2_meta.provider_ctr[s] = provider_found ? provider_ctr : '0;
      p2_alt_used[s] = provider_found && provider_new && use_alt_q[UseAltWidth-1];
      if (!provider_found) begin
        p2_taken[s] = base_taken;
      end else if (p2_alt_used[s]) begin
        p2_taken[s] = p2_meta.alt_taken[s];
      end else begin
        p2_taken[s] = provider_ctr[TageCtrWidth-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // P3
  // ---------------------------------------------------------------------------
  logic                                    p2_valid_q;
  logic       [NumSlots-1:0]               p3_taken_q;
  logic       [NumSlots-1:0][CtrWidth-1:0] p3_ctr_q;
  tage_meta_t                              p3_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p3_taken_q <= '0;
      p3_ctr_q   <= '0;
      p3_meta_q  <= '0;
    end else begin
      if (flush_i) begin
        p2_valid_q <= 1'b0;
      end else if (p1_fire_i) begin
        p2_valid_q <= 1'b1;
      end else if (p2_fire_i) begin
        p2_valid_q <= 1'b0;
      end
      if (p2_fire_i) begin
        p3_taken_q <= p2_taken;
        p3_ctr_q   <= bim_p2_ctr;
        p3_meta_q  <= p2_meta;
      end
    end
  end

  assign p3_taken_o = p3_taken_q;
  assign p3_ctr_o   = p3_ctr_q;
  assign p3_meta_o  = p3_meta_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // The history moves with the P1 block, so the P1 guess and the table reads
  // fire together.
  `CU_ASSERT(SpecWithP1Fire, spec_valid_i |-> p1_fire_i)
  `CU_ASSERT_KNOWN(P1ValidKnown, p1_valid_i)
  `CU_ASSERT_KNOWN(P2FireKnown, p2_fire_i)
  `CU_ASSERT_KNOWN(FlushKnown, flush_i)
  `CU_ASSERT_KNOWN(ChkLoadKnown, chk_load_i)
  `CU_ASSERT_KNOWN(ChkPushKnown, chk_push_i)
  `CU_ASSERT_KNOWN(ChkChangeKnown, chk_change_o)
  `CU_ASSERT(FireNeedsBlock, p1_fire_i |-> p1_valid_i)
  `CU_ASSERT(P2FireNeedsBlock, p2_fire_i |-> p2_valid_q)
  `CU_ASSERT(NoReadDuringWrite, !(p1_fire_i && wr_valid_i))
  `CU_ASSERT(
      AllocAboveProvider,
      wr_valid_i && wr_train.alloc |-> (32'(wr_train.alloc_table) >= 32'(wr_i.entry.meta.tage.provider)))
  `CU_ASSERT(ProviderBelowAlt, p2_valid_q && alt_found |-> (alt_table < provider_table))
  `CU_COVER(CoverAllocate, wr_valid_i && wr_train.alloc)
  `CU_COVER(CoverAllocFail, wr_valid_i && wr_train.alloc_attempt && !wr_train.alloc)
  `CU_COVER(CoverAge, age)
  `CU_COVER(CoverUseAlt, p2_fire_i && (p2_alt_used != '0))
  `CU_COVER(CoverP2Stall, p2_valid_q && !p2_fire_i && !flush_i)
  `CU_COVER(CoverForwardBim, chk_load_i && (chk.entry.meta.bim_ctr != chk_i.entry.meta.bim_ctr))
  `CU_COVER(CoverForwardProvider,
            chk_load_i && (chk.entry.meta.tage.provider_ctr != chk_i.entry.meta.tage.provider_ctr))

  `CU_ASSERT_ONEHOT0(OneBimPick, bim_pick)
  `CU_ASSERT_ONEHOT0(OneEntryPick, entry_pick)
  `CU_ASSERT(StaleNotMerged, chk_stale |-> (chk.entry.meta.tage == chk_i.entry.meta.tage))

`ifndef CU_SYNTHESIS
  // The update buffer writes exactly the records that entered the ring, in
  // ring order, and never holds more than the ring.
  logic [RecentIdxWidth:0] waiting;
  logic                    head_is_write;

  assign waiting = recent_tail_q - recent_head_q;
  assign head_is_write = recent_valid_q[head_idx] &&
      (recent_q[head_idx].provider == wr_i.entry.meta.tage.provider) &&
      (recent_q[head_idx].bim_idx == wr_i.entry.start[BimIdxWidth:1]) &&
      (recent_q[head_idx].alloc == wr_train.alloc);

  `CU_ASSERT(RingCoversWaiting, waiting <= (RecentIdxWidth + 1)'(RecentEntries))
  `CU_ASSERT(PushLeavesWrite,
             chk_push_i && chk_change_o |-> (waiting < (RecentIdxWidth + 1)'(RecentEntries)))
  `CU_ASSERT(WriteHasRecord, wr_valid_i |-> (waiting != '0))
  `CU_ASSERT(WriteIsOldestRecord, wr_valid_i |-> head_is_write)

  // The youngest record still in the ring that is older than the one being
  // written and wrote its provider entry. A kept write must carry its tag.
  logic                      wr_table_valid;
  logic [TageTableWidth-1:0] wr_table;
  logic                      wr_table_written;
  logic                      wr_older_found;
  logic                      wr_older_same;

  assign wr_table_valid = (wr_i.entry.meta.tage.provider != '0);
  assign wr_table = wr_table_valid ? TageTableWidth'(wr_i.entry.meta.tage.provider - 1'b1) : '0;
  assign wr_table_written = wr_ram[wr_table] || (wr_state_op[wr_table] == StateWrite);

  always_comb begin
    logic [RecentIdxWidth-1:0] slot;
    logic                      provider_hit;
    logic                      alloc_hit;
    wr_older_found = 1'b0;
    wr_older_same  = 1'b0;
    for (int unsigned back = RecentEntries; back >= 1; back--) begin
      slot = head_idx - RecentIdxWidth'(back);
      provider_hit = !recent_q[slot].dropped &&
          (recent_q[slot].provider == wr_i.entry.meta.tage.provider) &&
          (recent_q[slot].idx == wr_idx[wr_table]);
      alloc_hit = recent_q[slot].alloc && (recent_q[slot].alloc_table == wr_table) &&
          (recent_q[slot].alloc_idx == wr_idx[wr_table]);
      if (wr_table_valid && (back + 32'(waiting) <= RecentEntries) && recent_valid_q[slot] &&
          (provider_hit || alloc_hit)) begin
        wr_older_found = 1'b1;
        wr_older_same  = alloc_hit ? (recent_q[slot].alloc_entry.tag == wr_tags[wr_table]) :
            (recent_q[slot].tag == wr_tags[wr_table]);
      end
    end
  end

  `CU_ASSERT(DroppedWriteLeavesEntry,
             wr_valid_i && wr_table_valid && wr_dropped |-> !wr_table_written)
  `CU_ASSERT(KeptWriteFollowsRing,
             wr_valid_i && wr_table_valid && wr_table_written |-> !wr_older_found || wr_older_same)
`endif

  `CU_COVER(CoverDropStale, chk_load_i && chk_stale)
  `CU_COVER(CoverDropWrite,
            wr_valid_i && wr_dropped && (wr_train.provider_ram_we || wr_train.provider_useful_we))
  `CU_COVER(CoverMergeAlloc, chk_load_i && chk_merge && ((entry_pick & entry_alloc) != '0))

  // held answer
  `CU_ASSERT(PushNeedsHeld, chk_push_i |-> held_valid_q)
  `CU_ASSERT(HeldKeepsProvider,
             held_valid_q |-> (held_meta_q.tage.provider == held_recent_q.provider))
  `CU_ASSERT(HeldEntersRing, held_leaves |=> (recent_q[$past(tail_idx)] == $past(held_recent_q)))
  `CU_ASSERT(HeldAnswerStable, held_valid_q && !chk_load_i |=> $stable(held_change_q) && $stable
                               (held_meta_q))
  `CU_COVER(CoverMergeLeaving, chk_load_i && (entry_pick[HeldCandidate] || bim_pick[HeldCandidate]))
  `CU_COVER(CoverUseAltOnlyChange, held_valid_q && chk_change_o && !held_change_q)

endmodule
