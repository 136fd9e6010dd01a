// Equivalence harness of mutant M61 of the fill writer

// The writer (gold) and its mutated copy (gate) power up with the same
// register values, take the same inputs with reset in the first cycle, and
// must drive the same outputs in every cycle. The inputs are free except for
// the rules the writer asserts about them and the contracts of the windows
// and tags it reads (Micro-op cache fill unit, "The scan" and "Lines of the
// window"; Micro-op cache and fast path, "Organization").
module cu_uc_fill_write_m61_formal
  import cu_pkg::*;
  import cu_uc_pkg::*;
  import cu_uc_fill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,

    input logic [FillKills-1:0]                     kill_valid_i,
    input logic [FillKills-1:0][IcacheSetWidth-1:0] kill_set_i,
    input logic [FillKills-1:0][IcacheWayWidth-1:0] kill_way_i,

    input logic         window_valid_i,
    input fill_window_t window_i,

    input uc_line_t read_line_i,

    input logic        tag_req_ready_i,
    input logic        tag_rsp_valid_i,
    input uc_tag_rsp_t tag_rsp_i,

    input logic wr_ready_i,

    input lru_age_t lru_age_i
);

  typedef struct packed {
    logic        window_pop;
    logic        hold_valid;
    ring_ptr_t   hold_ptr;
    ring_ptr_t   read_ptr;
    logic        tag_req_valid;
    uc_index_t   tag_req;
    logic        inv_valid;
    uc_inv_t     inv;
    logic        wr_valid;
    uc_fill_wr_t wr;
    uc_index_t   lru_index;
    logic        lru_write_valid;
  } side_t;

  side_t gold_out;
  side_t gate_out;

  cu_uc_fill_write gold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .kill_valid_i     (kill_valid_i),
      .kill_set_i       (kill_set_i),
      .kill_way_i       (kill_way_i),
      .window_valid_i   (window_valid_i),
      .window_i         (window_i),
      .window_pop_o     (gold_out.window_pop),
      .hold_valid_o     (gold_out.hold_valid),
      .hold_ptr_o       (gold_out.hold_ptr),
      .read_ptr_o       (gold_out.read_ptr),
      .read_line_i      (read_line_i),
      .tag_req_valid_o  (gold_out.tag_req_valid),
      .tag_req_o        (gold_out.tag_req),
      .tag_req_ready_i  (tag_req_ready_i),
      .tag_rsp_valid_i  (tag_rsp_valid_i),
      .tag_rsp_i        (tag_rsp_i),
      .inv_valid_o      (gold_out.inv_valid),
      .inv_o            (gold_out.inv),
      .wr_valid_o       (gold_out.wr_valid),
      .wr_o             (gold_out.wr),
      .wr_ready_i       (wr_ready_i),
      .lru_index_o      (gold_out.lru_index),
      .lru_age_i        (lru_age_i),
      .lru_write_valid_o(gold_out.lru_write_valid)
  );

  cu_uc_fill_write_m61 gate (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .kill_valid_i     (kill_valid_i),
      .kill_set_i       (kill_set_i),
      .kill_way_i       (kill_way_i),
      .window_valid_i   (window_valid_i),
      .window_i         (window_i),
      .window_pop_o     (gate_out.window_pop),
      .hold_valid_o     (gate_out.hold_valid),
      .hold_ptr_o       (gate_out.hold_ptr),
      .read_ptr_o       (gate_out.read_ptr),
      .read_line_i      (read_line_i),
      .tag_req_valid_o  (gate_out.tag_req_valid),
      .tag_req_o        (gate_out.tag_req),
      .tag_req_ready_i  (tag_req_ready_i),
      .tag_rsp_valid_i  (tag_rsp_valid_i),
      .tag_rsp_i        (tag_rsp_i),
      .inv_valid_o      (gate_out.inv_valid),
      .inv_o            (gate_out.inv),
      .wr_valid_o       (gate_out.wr_valid),
      .wr_o             (gate_out.wr),
      .wr_ready_i       (wr_ready_i),
      .lru_index_o      (gate_out.lru_index),
      .lru_age_i        (lru_age_i),
      .lru_write_valid_o(gate_out.lru_write_valid)
  );

  // ---------------------------------------------------------------------------
  // Reset and input rules
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic grant_q;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) grant_q <= 1'b0;
    else grant_q <= gold_out.tag_req_valid && tag_req_ready_i;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      // ResponseAfterGrant of the writer
      assume (tag_rsp_valid_i == grant_q);
      // a closed window holds at least one instruction
      if (window_valid_i) assume ({1'b0, window_i.first} < window_i.last_end);
      // AtMostThreeLines and ReadLinesDisjoint of the writer, and every line
      // holds an instruction
      if (gold.read_valid_q) begin
        assume ($countones(gold.chk_lines) <= UcMaxWindowLines);
        assume (!gold.chk_overlap);
        for (int w = 0; w < UcWays; w++) begin
          if (gold.chk_lines[w]) assume (gold.chk_lo[w] < gold.chk_hi[w]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The line write fields are compared only with a write, because after the
  // third line write_idx_q points past write_line_q and both read undefined
  // bits while idle.
  always_comb begin
    assert (gold_out.window_pop == gate_out.window_pop);
    assert (gold_out.hold_valid == gate_out.hold_valid);
    assert (gold_out.hold_ptr == gate_out.hold_ptr);
    assert (gold_out.tag_req_valid == gate_out.tag_req_valid);
    assert (gold_out.tag_req == gate_out.tag_req);
    assert (gold_out.inv_valid == gate_out.inv_valid);
    assert (gold_out.inv == gate_out.inv);
    assert (gold_out.wr_valid == gate_out.wr_valid);
    assert (gold_out.lru_index == gate_out.lru_index);
    assert (gold_out.lru_write_valid == gate_out.lru_write_valid);
    if (gold_out.wr_valid) begin
      assert (gold_out.wr == gate_out.wr);
      assert (gold_out.read_ptr == gate_out.read_ptr);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the proof inductive
  // ---------------------------------------------------------------------------
  function automatic logic holds_one(fill_window_t window);
    return {1'b0, window.first} < window.last_end;
  endfunction

  // The copies power up with the same register values, data registers
  // included, and then hold the same values in every cycle.
  `define M61_SAME(__reg) \
    if (init_q) assume (gold.__reg == gate.__reg); \
    assert (gold.__reg == gate.__reg);

  always_comb begin
    `M61_SAME(req_valid_q)
    `M61_SAME(req_dead_q)
    `M61_SAME(req_window_q)
    `M61_SAME(wait_valid_q)
    `M61_SAME(wait_window_q)
    `M61_SAME(rsp_expect_q)
    `M61_SAME(read_valid_q)
    `M61_SAME(read_window_q)
    `M61_SAME(read_rsp_q)
    `M61_SAME(check_valid_q)
    `M61_SAME(check_window_q)
    `M61_SAME(check_ways_q)
    `M61_SAME(check_lines_q)
    `M61_SAME(check_clash_q)
    `M61_SAME(check_adj_q)
    `M61_SAME(check_lo_q)
    `M61_SAME(check_hi_q)
    `M61_SAME(check_cum_q)
    `M61_SAME(pack_valid_q)
    `M61_SAME(pack_window_q)
    `M61_SAME(pack_ways_q)
    `M61_SAME(pack_keep_q)
    `M61_SAME(pack_remove_q)
    `M61_SAME(pack_conn_q)
    `M61_SAME(pack_lo_q)
    `M61_SAME(pack_hi_q)
    `M61_SAME(pack_empty_q)
    `M61_SAME(pack_cum_q)
    `M61_SAME(pack_next_cut_q)
    `M61_SAME(plan_valid_q)
    `M61_SAME(plan_window_q)
    `M61_SAME(plan_ways_q)
    `M61_SAME(plan_keep_q)
    `M61_SAME(plan_remove_q)
    `M61_SAME(plan_conn_q)
    `M61_SAME(plan_lines_q)
    `M61_SAME(plan_line_q)
    `M61_SAME(pick_valid_q)
    `M61_SAME(pick_window_q)
    `M61_SAME(pick_ways_q)
    `M61_SAME(pick_kept_q)
    `M61_SAME(pick_freed_q)
    `M61_SAME(pick_age_q)
    `M61_SAME(pick_lines_q)
    `M61_SAME(pick_line_q)
    `M61_SAME(write_busy_q)
    `M61_SAME(write_inv_q)
    `M61_SAME(write_window_q)
    `M61_SAME(write_kill_ways_q)
    `M61_SAME(write_lines_q)
    `M61_SAME(write_idx_q)
    `M61_SAME(write_line_q)
  end

  `undef M61_SAME

  // Every stage of the gold copy keeps what the input rules said of its window
  // and lines. With these the trim never leaves a fill whose two ends meet,
  // and only such a fill tells the copies apart.
  always_comb begin
    if (gold.req_valid_q) assert (holds_one(gold.req_window_q));
    if (gold.wait_valid_q) assert (holds_one(gold.wait_window_q));
    if (gold.read_valid_q) assert (holds_one(gold.read_window_q));
    if (gold.check_valid_q) begin
      assert (holds_one(gold.check_window_q));
      assert ($countones(gold.check_lines_q) <= UcMaxWindowLines);
      for (int w = 0; w < UcWays; w++) begin
        if (gold.check_lines_q[w]) assert (gold.check_lo_q[w] < gold.check_hi_q[w]);
        for (int v = 0; v < UcWays; v++) begin
          assert (gold.check_adj_q[w][v] == (w != v && gold.check_lines_q[w] &&
                                             gold.check_lines_q[v] &&
                                             gold.check_hi_q[w] == gold.check_lo_q[v]));
          if (w != v && gold.check_lines_q[w] && gold.check_lines_q[v]) begin
            assert (!(gold.check_lo_q[w] < gold.check_hi_q[v] &&
                      gold.check_lo_q[v] < gold.check_hi_q[w]));
          end
        end
      end
    end
    // a line write never indexes past the planned lines
    if (gold.pick_valid_q) assert (gold.pick_lines_q != '0);
    if (gold.write_busy_q) assert (gold.write_idx_q < gold.write_lines_q);
  end

  // ---------------------------------------------------------------------------
  // Reachability, so that the input rules leave the trim and the writes work
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      // kept chains at both ends of the fill with parcels left between them
      cover (gold.check_valid_q && !gold.trm_empty &&
             gold.trm_lo != {1'b0, gold.check_window_q.first} &&
             gold.trm_hi != gold.check_window_q.last_end);
      // a fill covered whole by a kept chain
      cover (gold.check_valid_q && gold.trm_keep != '0 && gold.trm_lo >= gold.trm_hi);
      // a granted line write
      cover (gold_out.wr_valid && wr_ready_i);
    end
  end

endmodule
