`include "cu_assert.svh"

// TAGE direction predictor: the bimodal base, six tagged tables and the
// speculative history that indexes them. All tables are read when P1 fires,
// with indices and tags hashed from the block start and the history before the
// block. At P2 the tags are compared on the RAM output, the longest hit becomes
// the provider and the next one the alternate, and the result is registered
// for P3. Training from committed blocks writes only the values that change,
// judged against what the last records entering the update buffer leave in the
// arrays rather than against the stale values read at prediction.
module cu_tage
  import cu_pkg::*;
  import cu_tage_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset synchronously in their disable clause,
    // which Verilator reports against the asynchronous flops.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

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
  // bimodal word and the provider entry, and train a block from the youngest
  // of them for the same word or entry. The ring is as deep as the buffer, so
  // it covers every record still waiting for its write.
  localparam int unsigned RecentEntries = cu_pred_pkg::UpdEntries;
  localparam int unsigned RecentIdxWidth = $clog2(RecentEntries);

  tage_recent_t [ RecentEntries-1:0]                   recent_q;
  logic         [ RecentEntries-1:0]                   recent_valid_q;
  logic         [RecentIdxWidth-1:0]                   recent_tail_q;
  logic         [   BimIdxWidth-1:0]                   chk_bim_idx;
  logic         [    TageTables-1:0][TageIdxWidth-1:0] chk_idx;
  logic         [    TageTables-1:0][TageTagWidth-1:0] chk_tags;
  logic         [TageTableWidth-1:0]                   chk_table;
  tage_recent_t                                        chk_recent;

  for (genvar t = 0; t < TageTables; t++) begin : g_chk_hash
    assign chk_tags[t] = tage_tag(t, chk_i.entry.start, chk_i.entry.hist);
    assign chk_idx[t]  = tage_index(t, chk_i.entry.start, chk_i.entry.hist);
  end

  assign chk_bim_idx = chk_i.entry.start[BimIdxWidth:1];
  assign chk_table = (chk_i.entry.meta.tage.provider == '0) ? '0 :
      TageTableWidth'(chk_i.entry.meta.tage.provider - 1'b1);

  // youngest match wins
  always_comb begin
    logic [RecentIdxWidth-1:0] idx;
    chk = chk_i;
    for (int age = RecentEntries; age >= 1; age--) begin
      idx = recent_tail_q - RecentIdxWidth'(age);
      if (recent_valid_q[idx] && recent_q[idx].bim_valid &&
          (recent_q[idx].bim_idx == chk_bim_idx)) begin
        chk.entry.meta.bim_ctr = recent_q[idx].bim_ctr;
      end
      if (recent_valid_q[idx] && (recent_q[idx].provider != '0) &&
          (recent_q[idx].provider == chk_i.entry.meta.tage.provider) &&
          (recent_q[idx].idx == chk_idx[chk_table]) && (recent_q[idx].tag == chk_tags[chk_table])) begin
        chk.entry.meta.tage.provider_ctr    = recent_q[idx].ctr;
        chk.entry.meta.tage.provider_useful = recent_q[idx].useful;
      end
    end
  end

  assign chk_meta_o = chk.entry.meta;

  // ---------------------------------------------------------------------------
  // Training decisions
  // ---------------------------------------------------------------------------
  logic        [ TageTables-1:0][TageTagWidth-1:0] wr_tags;
  logic        [ TageTables-1:0][TageIdxWidth-1:0] wr_idx;
  // the check reads only what tells whether anything changes
  /* verilator lint_off UNUSEDSIGNAL */
  tage_train_t                                     chk_train;
  /* verilator lint_on UNUSEDSIGNAL */
  tage_train_t                                     wr_train;
  logic        [UseAltWidth-1:0]                   use_alt_q;
  logic        [UseAltWidth-1:0]                   chk_use_alt;
  logic        [   AgeWidth-1:0]                   age_count_q;
  logic                                            age;

  for (genvar t = 0; t < TageTables; t++) begin : g_train_hash
    assign wr_tags[t] = tage_tag(t, wr_i.entry.start, wr_i.entry.hist);
    assign wr_idx[t]  = tage_index(t, wr_i.entry.start, wr_i.entry.hist);
  end

  assign chk_train = tage_train(chk.entry, chk_tags);
  assign wr_train = tage_train(wr_i.entry, wr_tags);

  assign chk_use_alt = use_alt_update(use_alt_q, chk_train.use_alt_move, chk_train.use_alt_up);
  assign chk_change_o = bim_chk_change || chk_train.provider_ram_we ||
      chk_train.provider_useful_we || chk_train.alloc_attempt || (chk_use_alt != use_alt_q);

  assign age = wr_valid_i && wr_train.alloc_attempt && (age_count_q == '1);

  always_comb begin
    chk_recent           = '0;
    chk_recent.bim_valid = (chk.entry.meta.tage.provider == '0);
    chk_recent.bim_idx   = chk_bim_idx;
    chk_recent.bim_ctr   = bim_chk_word;
    chk_recent.provider  = chk.entry.meta.tage.provider;
    chk_recent.idx       = chk_idx[chk_table];
    chk_recent.tag       = chk_tags[chk_table];
    chk_recent.ctr       = chk_train.provider_entry.ctr;
    chk_recent.useful    = chk_train.provider_useful;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
      recent_tail_q  <= '0;
    end else if (chk_push_i && chk_change_o) begin
      recent_valid_q[recent_tail_q] <= 1'b1;
      recent_tail_q                 <= recent_tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_push_i && chk_change_o) begin
      recent_q[recent_tail_q] <= chk_recent;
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
      wr_ram[t] = wr_valid_i && ((is_provider && wr_train.provider_ram_we) || is_alloc);
      wr_entry[t] = is_alloc ? wr_train.alloc_entry : wr_train.provider_entry;
      wr_state_op[t] = StateKeep;
      wr_useful[t] = '0;
      if (wr_valid_i) begin
        if (is_alloc) begin
          wr_state_op[t] = StateWrite;
        end else if (is_provider && wr_train.provider_useful_we) begin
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
  `CU_ASSERT_KNOWN(ChkPushKnown, chk_push_i)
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
  `CU_COVER(CoverForwardBim, chk_push_i && (chk.entry.meta.bim_ctr != chk_i.entry.meta.bim_ctr))
  `CU_COVER(CoverForwardProvider,
            chk_push_i && (chk.entry.meta.tage.provider_ctr != chk_i.entry.meta.tage.provider_ctr))

endmodule
