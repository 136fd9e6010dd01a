`include "cu_assert.svh"

// Instruction TLB: 48 fully associative entries in flops. The block in P1 is
// searched for its start page and, when it crosses, the next page, and the PMP
// check of its start line and next line runs on the searched pages in the same
// cycle. The result is registered and answers the request at P2, so the answer
// leaves from flops. A request that misses is held and searched again every
// cycle while one walk at a time goes through the walker port; the first
// complete answer is latched until the predictor replaces or flushes it.
module cu_itlb
  import cu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // lookup from the predictor
    input  logic      req_valid_i,
    input  itlb_req_t req_i,
    output logic      resp_valid_o,
    output trans_t    resp_o,
    input  logic      flush_i,

    // translation state
    input satp_t                                       satp_i,
    input priv_e                                       priv_i,
    input pmp_cfg_t [PmpEntries-1:0]                   pmp_cfg_i,
    input logic     [PmpEntries-1:0][PmpAddrWidth-1:0] pmp_addr_i,

    // sfence.vma from recovery
    input logic    sfence_valid_i,
    input sfence_t sfence_i,

    // page walker
    output logic      ptw_req_valid_o,
    input  logic      ptw_req_ready_i,
    output ptw_req_t  ptw_req_o,
    input  logic      ptw_resp_valid_i,
    input  ptw_resp_t ptw_resp_i,

    output logic ev_miss_o,
    output logic ev_pmp_deny_o
);

  localparam int unsigned NumPages = 2;
  localparam int unsigned EntryIdxWidth = $clog2(ItlbEntries);
  localparam int unsigned VpnLevels = VpnWidth / VpnLevelWidth;
  localparam int unsigned LevelWidth = $clog2(VpnLevels);

  localparam logic [LevelWidth-1:0] Level1G = LevelWidth'(2);
  localparam logic [LevelWidth-1:0] Level512G = LevelWidth'(3);

  // VA bit 47 and bit 38 inside a virtual page number
  localparam int unsigned VpnTopBit = VpnWidth - 1;
  localparam int unsigned Sv39TopBit = 3 * VpnLevelWidth - 1;

  localparam int unsigned LineIdxWidth = PageOffsetWidth - LineOffsetWidth;

  // compare level fields from the page level up
  function automatic logic vpn_match(logic [VpnWidth-1:0] a, logic [VpnWidth-1:0] b,
                                     logic [LevelWidth-1:0] level);
    logic same;
    same = 1'b1;
    for (int unsigned s = 0; s < VpnLevels; s++) begin
      if ((s >= int'(level)) &&
          (a[s*VpnLevelWidth+:VpnLevelWidth] != b[s*VpnLevelWidth+:VpnLevelWidth])) begin
        same = 1'b0;
      end
    end
    return same;
  endfunction

  // fill fields below the page level from the VPN
  function automatic logic [PpnWidth-1:0] ppn_merge(
      logic [PpnWidth-1:0] ppn, logic [VpnWidth-1:0] vpn, logic [LevelWidth-1:0] level);
    logic [PpnWidth-1:0] merged;
    merged = ppn;
    for (int unsigned s = 0; s < VpnLevels; s++) begin
      if (s < int'(level)) begin
        merged[s*VpnLevelWidth+:VpnLevelWidth] = vpn[s*VpnLevelWidth+:VpnLevelWidth];
      end
    end
    return merged;
  endfunction

  function automatic logic [LevelWidth-1:0] level_max(logic [LevelWidth-1:0] a,
                                                      logic [LevelWidth-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [EntryIdxWidth-1:0] first_set(logic [ItlbEntries-1:0] vec);
    logic [EntryIdxWidth-1:0] idx;
    idx = '0;
    for (int i = ItlbEntries - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = EntryIdxWidth'(i);
      end
    end
    return idx;
  endfunction

  // ---------------------------------------------------------------------------
  // Entry array
  // ---------------------------------------------------------------------------
  logic   [ ItlbEntries-1:0]                 entry_valid_q;
  logic   [ ItlbEntries-1:0]                 entry_valid_d;
  logic   [ ItlbEntries-1:0]                 entry_used_q;
  logic   [ ItlbEntries-1:0]                 entry_used_d;
  logic   [ ItlbEntries-1:0][  VpnWidth-1:0] entry_vpn_q;
  logic   [ ItlbEntries-1:0][LevelWidth-1:0] entry_level_q;
  logic   [ ItlbEntries-1:0]                 entry_huge_q;
  logic   [ ItlbEntries-1:0][ AsidWidth-1:0] entry_asid_q;
  logic   [ ItlbEntries-1:0]                 entry_global_q;
  logic   [ ItlbEntries-1:0][  PpnWidth-1:0] entry_ppn_q;
  logic   [ ItlbEntries-1:0]                 entry_exec_q;
  logic   [ ItlbEntries-1:0]                 entry_user_q;
  logic   [ ItlbEntries-1:0]                 entry_accessed_q;

  // ---------------------------------------------------------------------------
  // Held request
  // ---------------------------------------------------------------------------
  logic                                      req_valid_q;
  logic                                      req_valid_d;
  logic                                      req_crosses_q;
  logic   [LineIdxWidth-1:0]                 req_line_idx_q;
  logic                                      req_upper_half_q;
  logic   [    NumPages-1:0][  VpnWidth-1:0] page_vpn_q;
  logic   [    NumPages-1:0][  VpnWidth-1:0] page_vpn_d;
  logic   [    NumPages-1:0]                 page_noncanon_q;
  logic   [    NumPages-1:0]                 page_noncanon_d;
  logic   [    NumPages-1:0]                 page_sv39_bad_q;
  logic   [    NumPages-1:0]                 page_sv39_bad_d;
  fault_e [    NumPages-1:0]                 walk_fault_q;
  fault_e [    NumPages-1:0]                 walk_fault_d;
  logic                                      done_q;
  logic                                      done_d;
  logic                                      missed_q;
  logic                                      missed_d;
  trans_t                                    held_q;

  // next page and canonical checks
  always_comb begin
    page_vpn_d[0] = req_i.start[VaddrWidth-1:PageOffsetWidth];
    page_vpn_d[1] = page_vpn_d[0] + 1'b1;

    // stepping from the top of the lower half sets bit 47 of a canonical address
    page_noncanon_d[0] = req_i.noncanonical;
    page_noncanon_d[1] = req_i.noncanonical ||
        (!page_vpn_d[0][VpnTopBit] && (&page_vpn_d[0][VpnTopBit-1:0]));

    for (int p = 0; p < NumPages; p++) begin
      page_sv39_bad_d[p] = !((&page_vpn_d[p][VpnTopBit:Sv39TopBit]) ||
                             (~|page_vpn_d[p][VpnTopBit:Sv39TopBit]));
    end
  end

  // ---------------------------------------------------------------------------
  // Search key
  // ---------------------------------------------------------------------------
  // The held request is searched again while it waits for its answer, and
  // otherwise the block in P1, which becomes the request when P1 fires. The
  // choice comes from registers only, because req_valid_i arrives late.
  logic                                       search_valid_q;
  logic                                       search_valid_d;
  logic                                       search_ready_q;
  logic   [    NumPages-1:0]                  search_miss_q;
  logic   [    NumPages-1:0][ItlbEntries-1:0] search_hit_q;
  logic                                       search_second_q;
  trans_t                                     search_trans_q;

  logic                                       answer_ready;
  logic                                       key_held;
  logic                                       walk_resp;
  logic   [    NumPages-1:0][   VpnWidth-1:0] key_vpn;
  logic   [    NumPages-1:0]                  key_noncanon;
  logic   [    NumPages-1:0]                  key_sv39_bad;
  fault_e [    NumPages-1:0]                  key_walk_fault;
  logic                                       key_crosses;
  logic   [LineIdxWidth-1:0]                  key_line_idx;
  logic                                       key_upper_half;

  assign answer_ready = search_valid_q && search_ready_q;
  assign key_held = req_valid_q && !done_q && !answer_ready;

  always_comb begin
    if (key_held) begin
      key_vpn        = page_vpn_q;
      key_noncanon   = page_noncanon_q;
      key_sv39_bad   = page_sv39_bad_q;
      key_walk_fault = walk_fault_q;
      key_crosses    = req_crosses_q;
      key_line_idx   = req_line_idx_q;
      key_upper_half = req_upper_half_q;
    end else begin
      key_vpn        = page_vpn_d;
      key_noncanon   = page_noncanon_d;
      key_sv39_bad   = page_sv39_bad_d;
      key_walk_fault = {NumPages{FaultNone}};
      key_crosses    = req_i.crosses;
      key_line_idx   = req_i.start[PageOffsetWidth-1:LineOffsetWidth];
      key_upper_half = req_i.start[LineOffsetWidth-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Search of both pages
  // ---------------------------------------------------------------------------
  logic bare;
  logic sv39;

  logic [NumPages-1:0][ItlbEntries-1:0] page_hit;
  logic [NumPages-1:0][ItlbEntries-1:0][PpnWidth-1:0] page_entry_ppn;
  logic [NumPages-1:0][PpnWidth-1:0] hit_ppn;
  logic [NumPages-1:0][PpnWidth-1:0] page_ppn;
  logic [NumPages-1:0] page_exec;
  logic [NumPages-1:0] page_user;
  logic [NumPages-1:0] page_accessed;
  logic [NumPages-1:0] page_ready;
  logic [NumPages-1:0] page_miss;
  fault_e [NumPages-1:0] page_fault;

  assign bare = (priv_i == PrivM) || !((satp_i.mode == SatpSv39) || (satp_i.mode == SatpSv48));
  assign sv39 = (satp_i.mode == SatpSv39);

  always_comb begin
    for (int p = 0; p < NumPages; p++) begin
      for (int i = 0; i < ItlbEntries; i++) begin
        page_hit[p][i] = entry_valid_q[i] && vpn_match(entry_vpn_q[i], key_vpn[p], entry_level_q[i])
            && (entry_global_q[i] || (entry_asid_q[i] == satp_i.asid));
        page_entry_ppn[p][i] = ppn_merge(entry_ppn_q[i], key_vpn[p], entry_level_q[i]);
      end
    end
  end

  // hits are one-hot, so an and-or mux selects the entry
  always_comb begin
    for (int p = 0; p < NumPages; p++) begin
      hit_ppn[p] = '0;
      for (int i = 0; i < ItlbEntries; i++) begin
        hit_ppn[p] |= page_entry_ppn[p][i] & {PpnWidth{page_hit[p][i]}};
      end
      page_exec[p]     = |(page_hit[p] & entry_exec_q);
      page_user[p]     = |(page_hit[p] & entry_user_q);
      page_accessed[p] = |(page_hit[p] & entry_accessed_q);
    end
  end

  // checks per page, with the physical page cleared on a fault
  always_comb begin
    for (int p = 0; p < NumPages; p++) begin
      page_ready[p] = 1'b1;
      page_fault[p] = FaultNone;
      page_ppn[p]   = hit_ppn[p];
      if (bare) begin
        page_ppn[p] = key_vpn[p];
        if (key_vpn[p][VpnTopBit] || key_noncanon[p]) begin
          page_fault[p] = FaultAccess;
        end
      end else if (key_noncanon[p] || (sv39 && key_sv39_bad[p])) begin
        page_fault[p] = FaultPage;
      end else if (key_walk_fault[p] != FaultNone) begin
        page_fault[p] = key_walk_fault[p];
      end else if (|page_hit[p]) begin
        if (!page_exec[p] || !page_accessed[p] ||
            ((priv_i == PrivS) && page_user[p]) ||
            ((priv_i == PrivU) && !page_user[p])) begin
          page_fault[p] = FaultPage;
        end
      end else begin
        page_ready[p] = 1'b0;
      end
      if (page_fault[p] != FaultNone) begin
        page_ppn[p] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Search result
  // ---------------------------------------------------------------------------
  logic   second_needed;
  logic   search_ready;
  logic   answer;
  trans_t search_trans;

  // a faulting start page ends the block at its first instruction, so the next
  // page is not translated and carries the same fault to keep it from being fetched
  assign second_needed = key_crosses && (page_fault[0] == FaultNone);
  assign search_ready  = page_ready[0] && (!second_needed || page_ready[1]);

  assign page_miss[0]  = !page_ready[0];
  assign page_miss[1]  = page_ready[0] && second_needed && !page_ready[1];

  // PMP on the start line and the line after it, which may be on the second page
  logic [LineAddrWidth-1:0] pmp_line0;
  logic [LineAddrWidth-1:0] pmp_line1;
  logic                     pmp_deny_line0;
  logic                     pmp_deny_line1;
  logic                     next_line_in_page;
  logic                     next_line_checked;

  assign next_line_in_page = ~&key_line_idx;
  assign pmp_line0 = {page_ppn[0], key_line_idx};
  assign pmp_line1 = next_line_in_page ? {page_ppn[0], key_line_idx + LineIdxWidth'(1)} :
                                         {page_ppn[1], LineIdxWidth'(0)};
  // A block of 32 bytes and a straddling last parcel reaches the next line
  // only from the upper half of its start line.
  assign next_line_checked = (page_fault[0] == FaultNone) && key_upper_half &&
      (next_line_in_page || (second_needed && (page_fault[1] == FaultNone)));

  cu_pmp u_pmp_line0 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cfg_i (pmp_cfg_i),
      .addr_i(pmp_addr_i),
      .priv_i(priv_i),
      .line_i(pmp_line0),
      .deny_o(pmp_deny_line0)
  );

  cu_pmp u_pmp_line1 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cfg_i (pmp_cfg_i),
      .addr_i(pmp_addr_i),
      .priv_i(priv_i),
      .line_i(pmp_line1),
      .deny_o(pmp_deny_line1)
  );

  always_comb begin
    search_trans.ppn0    = page_ppn[0];
    search_trans.fault0  = page_fault[0];
    search_trans.crosses = key_crosses;
    search_trans.ppn1    = second_needed ? page_ppn[1] : '0;
    search_trans.fault1  = FaultNone;
    search_trans.pmp_deny0 = (page_fault[0] == FaultNone) && pmp_deny_line0;
    search_trans.pmp_deny1 = next_line_checked && pmp_deny_line1;
    if (key_crosses) begin
      search_trans.fault1 = second_needed ? page_fault[1] : page_fault[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------
  logic [NumPages-1:0] held_miss;

  // A result belongs to the request of the next cycle when the key was the
  // block that entered, or the held request that stayed. A result taken while
  // the entries or a walk fault change is dropped and the search repeats,
  // because it may miss an entry that is being installed or hit one being
  // removed.
  always_comb begin
    if (key_held) begin
      search_valid_d = !req_valid_i && !flush_i;
    end else begin
      search_valid_d = req_valid_i;
    end
    if (walk_resp || sfence_valid_i) begin
      search_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_valid_q <= 1'b0;
    end else begin
      search_valid_q <= search_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    search_ready_q  <= search_ready;
    search_miss_q   <= page_miss;
    search_hit_q    <= page_hit;
    search_second_q <= second_needed;
    search_trans_q  <= search_trans;
  end

  assign answer = req_valid_q && !done_q && answer_ready;
  assign held_miss = search_miss_q & {NumPages{req_valid_q && !done_q && search_valid_q}};

  assign resp_valid_o = req_valid_q && (done_q || answer_ready);
  assign resp_o = done_q ? held_q : search_trans_q;

  assign ev_miss_o = (|held_miss) && !missed_q;
  assign ev_pmp_deny_o = answer && search_trans_q.pmp_deny0;

  // ---------------------------------------------------------------------------
  // Walker port
  // ---------------------------------------------------------------------------
  logic     walk_req_q;
  logic     walk_req_d;
  logic     walk_wait_q;
  logic     walk_wait_d;
  logic     walk_killed_q;
  logic     walk_killed_d;
  logic     walk_owned_q;
  logic     walk_owned_d;
  logic     walk_page_q;
  logic     walk_idle;
  logic     walk_issue;
  logic     walk_outstanding;
  logic     walk_page_sel;
  logic     install;
  logic     walk_fault_keep;
  logic     request_drop;
  ptw_req_t walk_q;

  assign walk_idle = !walk_req_q && !walk_wait_q;
  assign walk_issue = walk_idle && (|held_miss) && !flush_i;
  assign walk_page_sel = !held_miss[0];
  assign walk_outstanding = walk_wait_q || (walk_req_q && ptw_req_ready_i);
  assign walk_resp = ptw_resp_valid_i && walk_outstanding;
  assign request_drop = req_valid_i || flush_i;

  // An sfence.vma in the response cycle also discards the result, because the
  // walker may have read the page table before the fence.
  assign install = walk_resp && (ptw_resp_i.fault == FaultNone) &&
                   !walk_killed_q && !sfence_valid_i;

  // A fault is kept for the held request only if the walk was made for it under
  // the current satp, because the request searches again after a satp write.
  assign walk_fault_keep = walk_resp && (ptw_resp_i.fault != FaultNone) &&
                           !walk_killed_q && !sfence_valid_i && walk_owned_q &&
                           !request_drop && (walk_q.mode == satp_i.mode) &&
                           (walk_q.asid == satp_i.asid);

  always_comb begin
    walk_req_d    = walk_req_q;
    walk_wait_d   = walk_wait_q;
    walk_killed_d = walk_killed_q;
    walk_owned_d  = walk_owned_q && !request_drop;

    if (walk_req_q && ptw_req_ready_i) begin
      walk_req_d  = 1'b0;
      walk_wait_d = 1'b1;
    end
    if (walk_resp) begin
      walk_wait_d = 1'b0;
    end
    if (sfence_valid_i && !walk_idle) begin
      walk_killed_d = 1'b1;
    end
    if (walk_issue) begin
      walk_req_d    = 1'b1;
      walk_killed_d = 1'b0;
      walk_owned_d  = !request_drop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_req_q    <= 1'b0;
      walk_wait_q   <= 1'b0;
      walk_killed_q <= 1'b0;
      walk_owned_q  <= 1'b0;
    end else begin
      walk_req_q    <= walk_req_d;
      walk_wait_q   <= walk_wait_d;
      walk_killed_q <= walk_killed_d;
      walk_owned_q  <= walk_owned_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_issue) begin
      walk_q.vpn  <= page_vpn_q[walk_page_sel];
      walk_q.mode <= satp_i.mode;
      walk_q.asid <= satp_i.asid;
      walk_page_q <= walk_page_sel;
    end
  end

  assign ptw_req_valid_o = walk_req_q;
  assign ptw_req_o = walk_q;

  // ---------------------------------------------------------------------------
  // Install and sfence.vma
  // ---------------------------------------------------------------------------
  logic                     new_huge;
  logic                     new_global;
  logic [   LevelWidth-1:0] new_level;
  logic [     PpnWidth-1:0] new_ppn;
  logic [  ItlbEntries-1:0] overlap;
  logic [  ItlbEntries-1:0] sfence_hit;
  logic [  ItlbEntries-1:0] used_set;
  logic [EntryIdxWidth-1:0] victim;
  logic [     VpnWidth-1:0] sfence_vpn;

  // A 512 GiB leaf is kept as the 1 GiB piece holding the walked address, with
  // the piece's index copied from the address into the physical page.
  assign new_huge = (ptw_resp_i.level == Level512G);
  assign new_global = ptw_resp_i.g;
  assign new_level = new_huge ? Level1G : ptw_resp_i.level;
  assign new_ppn = new_huge ? ppn_merge(ptw_resp_i.ppn, walk_q.vpn, Level512G) : ptw_resp_i.ppn;

  assign sfence_vpn = sfence_i.vaddr[VaddrWidth-1:PageOffsetWidth];

  always_comb begin
    for (int i = 0; i < ItlbEntries; i++) begin
      // entries that a lookup could hit together with the new one are dropped
      overlap[i] = entry_valid_q[i] &&
          vpn_match(entry_vpn_q[i], walk_q.vpn, level_max(entry_level_q[i], new_level)) &&
          (entry_global_q[i] || new_global || (entry_asid_q[i] == walk_q.asid));

      sfence_hit[i] = entry_valid_q[i] &&
          (!sfence_i.vaddr_valid ||
           vpn_match(entry_vpn_q[i], sfence_vpn, entry_huge_q[i] ? Level512G : entry_level_q[i])) &&
          (!sfence_i.asid_valid || (!entry_global_q[i] && (entry_asid_q[i] == sfence_i.asid)));
    end
  end

  // replacement: a free entry first, otherwise the first one not recently used
  assign victim = (&entry_valid_q) ? first_set(~entry_used_q) : first_set(~entry_valid_q);

  always_comb begin
    entry_valid_d = entry_valid_q;
    if (sfence_valid_i) begin
      entry_valid_d &= ~sfence_hit;
    end
    if (install) begin
      entry_valid_d &= ~overlap;
      entry_valid_d[victim] = 1'b1;
    end
  end

  always_comb begin
    used_set = '0;
    if (answer) begin
      used_set |= search_hit_q[0];
      if (search_second_q) begin
        used_set |= search_hit_q[1];
      end
    end
    if (install) begin
      used_set[victim] = 1'b1;
    end
    entry_used_d = entry_used_q | used_set;
    if (&(entry_used_d | ~entry_valid_d)) begin
      entry_used_d = used_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_used_q  <= '0;
    end else begin
      entry_valid_q <= entry_valid_d;
      entry_used_q  <= entry_used_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install) begin
      entry_vpn_q[victim]      <= walk_q.vpn;
      entry_level_q[victim]    <= new_level;
      entry_huge_q[victim]     <= new_huge;
      entry_asid_q[victim]     <= walk_q.asid;
      entry_global_q[victim]   <= new_global;
      entry_ppn_q[victim]      <= new_ppn;
      entry_exec_q[victim]     <= ptw_resp_i.x;
      entry_user_q[victim]     <= ptw_resp_i.u;
      entry_accessed_q[victim] <= ptw_resp_i.a;
    end
  end

  // ---------------------------------------------------------------------------
  // Held request registers
  // ---------------------------------------------------------------------------
  always_comb begin
    req_valid_d  = req_valid_q;
    done_d       = done_q || answer;
    missed_d     = missed_q || ev_miss_o;
    walk_fault_d = walk_fault_q;
    if (walk_fault_keep) begin
      walk_fault_d[walk_page_q] = ptw_resp_i.fault;
    end
    if (req_valid_i) begin
      req_valid_d  = 1'b1;
      done_d       = 1'b0;
      missed_d     = 1'b0;
      walk_fault_d = {NumPages{FaultNone}};
    end else if (flush_i) begin
      req_valid_d  = 1'b0;
      done_d       = 1'b0;
      missed_d     = 1'b0;
      walk_fault_d = {NumPages{FaultNone}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      done_q       <= 1'b0;
      missed_q     <= 1'b0;
      walk_fault_q <= {NumPages{FaultNone}};
    end else begin
      req_valid_q  <= req_valid_d;
      done_q       <= done_d;
      missed_q     <= missed_d;
      walk_fault_q <= walk_fault_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      req_crosses_q    <= req_i.crosses;
      req_line_idx_q   <= req_i.start[PageOffsetWidth-1:LineOffsetWidth];
      req_upper_half_q <= req_i.start[LineOffsetWidth-1];
      page_vpn_q       <= page_vpn_d;
      page_noncanon_q  <= page_noncanon_d;
      page_sv39_bad_q  <= page_sv39_bad_d;
    end
    if (answer) begin
      held_q <= search_trans_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // the fetch path needs no satp root, and R, W and D do not matter for execute
  logic unused_inputs;
  assign unused_inputs = ^{satp_i.ppn, ptw_resp_i.r, ptw_resp_i.w, ptw_resp_i.d};

  `CU_ASSERT(OneWalkOutstanding, !(walk_req_q && walk_wait_q))
  `CU_ASSERT(PtwRespOnlyOutstanding, ptw_resp_valid_i |-> walk_outstanding)
  `CU_ASSERT(SfenceKillsWalk, (sfence_valid_i && !walk_idle && !walk_resp) |=> walk_killed_q)
  `CU_ASSERT(NoInstallAfterSfence, install |-> !walk_killed_q && !sfence_valid_i)
  `CU_ASSERT(MissMeansNoAnswer,
             (req_valid_q && search_valid_q) |-> ((|search_miss_q) == !search_ready_q))
  `CU_ASSERT(VictimWhenFull, (&entry_valid_q) |-> !(&entry_used_q))
  `CU_ASSERT_STABLE_HS(PtwReqStable, ptw_req_valid_o, ptw_req_ready_i, ptw_req_o)
  `CU_ASSERT_ONEHOT0(Page0HitOnehot, page_hit[0])
  `CU_ASSERT_ONEHOT0(Page1HitOnehot, page_hit[1])
  `CU_ASSERT(RespHeld, (resp_valid_o && !req_valid_i && !flush_i) |=> (resp_valid_o && $stable
                       (resp_o)))
  `CU_ASSERT_KNOWN(RespValidKnown, resp_valid_o)
  `CU_ASSERT_KNOWN(PtwReqValidKnown, ptw_req_valid_o)
  `CU_ASSERT(RespKnown, resp_valid_o |-> !$isunknown(resp_o))
  `CU_ASSERT(PtwReqKnown, ptw_req_valid_o |-> !$isunknown(ptw_req_o))
  `CU_ASSERT(PtwReqMode, ptw_req_valid_o |-> (ptw_req_o.mode inside {SatpSv39, SatpSv48}))

  `CU_COVER(CoverMiss, ev_miss_o)
  `CU_COVER(CoverWalkFault, walk_fault_keep)
  `CU_COVER(CoverSfenceDuringWalk, sfence_valid_i && walk_wait_q)
  `CU_COVER(CoverSecondPageFault, answer && search_second_q && (search_trans_q.fault1 != FaultNone))
  `CU_COVER(CoverHugeInstall, install && new_huge)
  `CU_COVER(CoverOverlapDrop, install && (|overlap))
  `CU_COVER(CoverFullReplace, install && (&entry_valid_q))
  `CU_COVER(CoverPmpDenyFirst, answer && search_trans_q.pmp_deny0)
  `CU_ASSERT(PmpNextLineFromUpperHalf, (resp_valid_o && resp_o.pmp_deny1) |-> req_upper_half_q)
  `CU_COVER(
      CoverPmpDenySecondPage,
      search_valid_d && !next_line_in_page && search_trans.pmp_deny1 && !search_trans.pmp_deny0)
  `CU_COVER(CoverSearchRepeat, req_valid_q && !done_q && !search_valid_q)

endmodule
