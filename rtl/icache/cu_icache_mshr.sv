`include "cu_assert.svh"

// Miss status holding registers and the AXI4 read master of the instruction
// cache. Every MSHR holds one line request, and its index is the AXI id, so
// responses can come back in any order and interleave beat by beat. A line
// whose two beats are in is offered to the cache as a fill, one at a time,
// and the entry is freed when the cache takes it.
module cu_icache_mshr
  import cu_pkg::*;
  import cu_icache_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  line_addr_t [NumHalves-1:0] lookup_line_i,
    output logic       [NumHalves-1:0] lookup_live_o,
    output logic       [NumHalves-1:0] lookup_stale_o,
    input  logic                       alloc_valid_i,
    output logic                       alloc_ready_o,
    input  line_addr_t                 alloc_line_i,
    input  logic                       alloc_prefetch_i,
    output logic                       prefetch_room_o,
    input  line_addr_t                 probe_line_i,
    output logic                       probe_match_o,
    input  logic                       inval_valid_i,
    input  line_addr_t                 inval_line_i,
    input  logic                       fencei_i,
    output logic                       fill_valid_o,
    output line_addr_t                 fill_line_o,
    output logic       [ LineBits-1:0] fill_data_o,
    output logic                       fill_err_o,
    output logic                       fill_stale_o,
    output logic                       fill_fenced_o,
    input  logic                       fill_done_i,
    output logic                       m_axi_arvalid_o,
    input  logic                       m_axi_arready_i,
    output axi_ar_t                    m_axi_ar_o,
    input  logic                       m_axi_rvalid_i,
    output logic                       m_axi_rready_o,
    input  axi_r_t                     m_axi_r_i
);

  mshr_t     [       NumMshrs-1:0]                   entry_q;
  mshr_t     [       NumMshrs-1:0]                   entry_d;

  // Line buffers are flops although the file is 8 Kib, because an R beat
  // write and a fill read of another entry happen in the same cycle.
  logic      [AxiBeatsPerLine-1:0][AxiDataWidth-1:0] buffer_q         [NumMshrs];

  logic                                              rready_q;
  logic                                              ar_valid_q;
  axi_ar_t                                           ar_q;
  logic                                              fill_sel_valid_q;
  mshr_idx_t                                         fill_sel_q;

  // Entry summaries
  logic      [       NumMshrs-1:0]                   free_mask;
  logic      [       NumMshrs-1:0]                   unsent_mask;
  logic      [       NumMshrs-1:0]                   full_mask;
  logic      [       NumMshrs-1:0]                   fill_candidates;
  logic      [       NumMshrs-1:0]                   inval_match;
  mshr_idx_t                                         free_idx;
  mshr_idx_t                                         unsent_idx;
  mshr_idx_t                                         full_idx;
  logic      [ MshrCountWidth-1:0]                   free_count;

  function automatic mshr_idx_t first_index(logic [NumMshrs-1:0] mask);
    mshr_idx_t idx;
    idx = '0;
    for (int i = NumMshrs - 1; i >= 0; i--) begin
      if (mask[i]) idx = mshr_idx_t'(i);
    end
    return idx;
  endfunction

  always_comb begin
    for (int i = 0; i < NumMshrs; i++) begin
      free_mask[i]   = !entry_q[i].valid;
      unsent_mask[i] = entry_q[i].valid && !entry_q[i].sent;
      full_mask[i]   = entry_q[i].valid && (&entry_q[i].beats);
      inval_match[i] = entry_q[i].valid && inval_valid_i && (entry_q[i].line == inval_line_i);
    end
  end

  assign free_idx   = first_index(free_mask);
  assign unsent_idx = first_index(unsent_mask);

  always_comb begin
    free_count = '0;
    for (int i = 0; i < NumMshrs; i++) begin
      free_count = free_count + MshrCountWidth'(free_mask[i]);
    end
  end

  // Demand lookup
  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      lookup_live_o[h]  = 1'b0;
      lookup_stale_o[h] = 1'b0;
      for (int i = 0; i < NumMshrs; i++) begin
        if (entry_q[i].valid && (entry_q[i].line == lookup_line_i[h])) begin
          lookup_live_o[h]  = lookup_live_o[h] | !entry_q[i].stale;
          lookup_stale_o[h] = lookup_stale_o[h] | entry_q[i].stale;
        end
      end
    end
  end

  // Prefetch probe, which also sees stale entries because their line is still on the bus
  always_comb begin
    probe_match_o = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (entry_q[i].valid && (entry_q[i].line == probe_line_i)) probe_match_o = 1'b1;
    end
  end

  // Allocation
  logic alloc_fire;

  assign alloc_ready_o   = |free_mask;
  assign alloc_fire      = alloc_valid_i && alloc_ready_o;
  assign prefetch_room_o = free_count > MshrCountWidth'(DemandReserve);

  // AR channel
  logic ar_load;
  logic ar_fire;

  assign ar_fire = ar_valid_q && m_axi_arready_i;
  assign ar_load = (!ar_valid_q || m_axi_arready_i) && (|unsent_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_q.id    <= AxiIdWidth'(unsent_idx);
        ar_q.addr  <= {entry_q[unsent_idx].line, {LineOffsetWidth{1'b0}}};
        ar_q.len   <= 8'(AxiBeatsPerLine - 1);
        ar_q.size  <= AxiSize32B;
        ar_q.burst <= AxiBurstIncr;
        ar_q.prot  <= AxiProtInsn;
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_ar_o      = ar_q;

  // R channel
  logic      r_fire;
  mshr_idx_t r_idx;
  logic      r_beat;
  logic      r_err;

  assign r_fire = m_axi_rvalid_i && rready_q;
  assign r_idx  = mshr_idx_t'(m_axi_r_i.id);
  assign r_beat = entry_q[r_idx].beats[0];
  assign r_err  = (m_axi_r_i.resp != AxiRespOkay);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign m_axi_rready_o = rready_q;

  for (genvar i = 0; i < NumMshrs; i++) begin : gen_buffer
    always_ff @(posedge clk_i) begin
      if (r_fire && (r_idx == mshr_idx_t'(i))) begin
        buffer_q[i][r_beat] <= m_axi_r_i.data;
      end
    end
  end

  // Fill selection
  always_comb begin
    fill_candidates = full_mask;
    if (fill_sel_valid_q) fill_candidates[fill_sel_q] = 1'b0;
  end

  assign full_idx = first_index(fill_candidates);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_sel_valid_q <= 1'b0;
      fill_sel_q       <= '0;
    end else if (!fill_sel_valid_q || fill_done_i) begin
      fill_sel_valid_q <= |fill_candidates;
      fill_sel_q       <= full_idx;
    end
  end

  assign fill_valid_o = fill_sel_valid_q;
  assign fill_line_o = entry_q[fill_sel_q].line;
  assign fill_data_o = buffer_q[fill_sel_q];
  assign fill_err_o = entry_q[fill_sel_q].err;
  assign fill_stale_o = entry_q[fill_sel_q].stale || inval_match[fill_sel_q] || fencei_i;
  assign fill_fenced_o = entry_q[fill_sel_q].fenced || fencei_i;

  // Entry update
  always_comb begin
    entry_d = entry_q;

    for (int i = 0; i < NumMshrs; i++) begin
      if (inval_match[i] || (fencei_i && entry_q[i].valid)) entry_d[i].stale = 1'b1;
      if (fencei_i && entry_q[i].valid) entry_d[i].fenced = 1'b1;
    end

    if (ar_load) entry_d[unsent_idx].sent = 1'b1;

    if (r_fire) begin
      entry_d[r_idx].beats[r_beat] = 1'b1;
      entry_d[r_idx].err           = entry_q[r_idx].err || r_err;
    end

    if (fill_done_i) entry_d[fill_sel_q] = '0;

    if (alloc_fire) begin
      entry_d[free_idx]          = '0;
      entry_d[free_idx].valid    = 1'b1;
      entry_d[free_idx].line     = alloc_line_i;
      entry_d[free_idx].demand   = !alloc_prefetch_i;
      entry_d[free_idx].prefetch = alloc_prefetch_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // Assertions
  `CU_ASSERT_STABLE_HS(ArStable, m_axi_arvalid_o, m_axi_arready_i, m_axi_ar_o)
  `CU_ASSERT_KNOWN(ArValidKnown, m_axi_arvalid_o)
  `CU_ASSERT_KNOWN(RValidKnown, m_axi_rvalid_i)
  `CU_ASSERT(RIdOutstanding,
             r_fire |-> (entry_q[r_idx].valid && entry_q[r_idx].sent && !(&entry_q[r_idx].beats)))
  `CU_ASSERT(RLastOnFinalBeat, r_fire |-> (m_axi_r_i.last == r_beat))
  `CU_ASSERT(FillDoneNeedsFill, fill_done_i |-> fill_sel_valid_q)
  `CU_ASSERT(FillIsFull, fill_sel_valid_q |-> full_mask[fill_sel_q])
  `CU_ASSERT(AllocNewLine, alloc_fire |-> !(|(~free_mask & lookup_match(alloc_line_i))))
  `CU_ASSERT(PrefetchLeavesReserve,
             (alloc_fire && alloc_prefetch_i) |-> (free_count > MshrCountWidth'(DemandReserve)))
  `CU_ASSERT(FencedIsStale, entry_q[fill_sel_q].fenced |-> entry_q[fill_sel_q].stale)
  `CU_COVER(PrefetchAlloc, alloc_fire && alloc_prefetch_i)
  `CU_COVER(AllEntriesBusy, free_mask == '0)

  function automatic logic [NumMshrs-1:0] lookup_match(line_addr_t line);
    logic [NumMshrs-1:0] match;
    for (int i = 0; i < NumMshrs; i++) begin
      match[i] = entry_q[i].valid && (entry_q[i].line == line);
    end
    return match;
  endfunction

  for (genvar i = 0; i < NumMshrs; i++) begin : gen_unique
    for (genvar j = i + 1; j < NumMshrs; j++) begin : gen_pair
      `CU_ASSERT(OneEntryPerLine,
                 !(entry_q[i].valid && entry_q[j].valid && (entry_q[i].line == entry_q[j].line)))
    end
  end

endmodule
