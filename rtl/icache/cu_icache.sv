`include "cu_assert.svh"

// 32 KiB 8-way instruction cache of the slow path. A fetch reads the data
// banks of both half-lines it needs in the request cycle and compares their
// tags from flops in the same cycle, so the next cycle only selects a way.
// Misses wait in one demand register while the MSHR file fetches the lines,
// and the demand is answered from its own buffer once every half has arrived.
// Fills, invalidations and fence.i update the valid bits, which are flops. The
// prefetcher and the invalidation port share a second copy of the tags.
module cu_icache
  import cu_pkg::*;
  import cu_icache_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     fetch_req_valid_i,
    input  logic     fetch_may_valid_i,
    output logic     fetch_req_ready_o,
    input  ic_req_t  fetch_req_i,
    output logic     fetch_resp_valid_o,
    output ic_resp_t fetch_resp_o,
    input  logic     fetch_flush_i,

    input  logic                  inval_valid_i,
    output logic                  inval_ready_o,
    // Bits 5:0 of inval_addr_i name a byte in the line and are ignored.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [PaddrWidth-1:0] inval_addr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  fencei_i,

    input  logic                     pf_valid_i,
    output logic                     pf_ready_o,
    input  logic [LineAddrWidth-1:0] pf_line_i,
    output logic                     pf_issue_o,

    // Lines lost to a fill's eviction [0] or to the invalidation port [1], and
    // the halves of a response whose line has gone since they were read
    output logic [KillPorts-1:0]                     kill_valid_o,
    output logic [KillPorts-1:0][IcacheSetWidth-1:0] kill_set_o,
    output logic [KillPorts-1:0][IcacheWayWidth-1:0] kill_way_o,

    output logic    m_axi_arvalid_o,
    input  logic    m_axi_arready_i,
    output axi_ar_t m_axi_ar_o,
    input  logic    m_axi_rvalid_i,
    output logic    m_axi_rready_o,
    input  axi_r_t  m_axi_r_i,

    output logic [MissCountWidth-1:0] ev_miss_o,
    output logic                      ev_stall_o
);

  // Cache state
  way_mask_t [IcacheSets-1:0] valid_q;
  way_mask_t [IcacheSets-1:0] valid_d;
  lru_t      [IcacheSets-1:0] lru_q;
  lru_t      [IcacheSets-1:0] lru_d;
  logic                       live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Demand register
  logic                                           demand_valid_q;
  logic                                           demand_first_q;
  logic                                           demand_same_line_q;
  demand_half_t [NumHalves-1:0]                   demand_q;
  logic         [NumHalves-1:0][HalfLineBits-1:0] demand_data_q;
  logic                                           demand_done;

  assign demand_done = demand_q[HalfLo].done && demand_q[HalfHi].done;

  // Fill control
  logic                           fill_valid;
  line_addr_t                     fill_line;
  logic       [     LineBits-1:0] fill_data;
  logic                           fill_err;
  logic                           fill_stale;
  logic                           fill_fenced;
  logic                           fill_install;
  logic                           fill_go;
  logic                           fill_write;
  set_t                           fill_set;
  way_t                           fill_way;
  logic       [FillWaitWidth-1:0] fill_wait_q;
  logic                           fill_steal_q;

  // Fetch handshake
  logic                           fetch_accept;
  logic                           fetch_may_accept;
  logic                           stale_resp;

  assign fetch_req_ready_o = live_q && !fill_steal_q && (!demand_valid_q || demand_done);
  assign fetch_accept      = fetch_req_valid_i && fetch_req_ready_o;
  assign fetch_may_accept  = fetch_may_valid_i && fetch_req_ready_o;

  // Request decode
  line_addr_t [NumHalves-1:0] req_line;
  set_t       [NumHalves-1:0] req_set;
  tag_t       [NumHalves-1:0] req_tag;
  logic       [NumHalves-1:0] req_need;
  logic       [NumHalves-1:0] req_upper;

  assign req_need[HalfLo]  = fetch_req_i.need_lo;
  assign req_need[HalfHi]  = fetch_req_i.need_hi;
  assign req_line[HalfLo]  = fetch_req_i.paddr_lo[PaddrWidth-1:LineOffsetWidth];
  assign req_line[HalfHi]  = fetch_req_i.paddr_hi[PaddrWidth-1:LineOffsetWidth];
  assign req_upper[HalfLo] = fetch_req_i.paddr_lo[HalfSelBit];
  assign req_upper[HalfHi] = fetch_req_i.paddr_hi[HalfSelBit];

  for (genvar h = 0; h < NumHalves; h++) begin : gen_req_half
    assign req_set[h] = req_line[h].set;
    assign req_tag[h] = req_line[h].tag;
  end

  // Fetch tag read
  parity_idx_t                  fetch_even_idx;
  parity_idx_t                  fetch_odd_idx;
  tag_t        [IcacheWays-1:0] fetch_even_tag;
  tag_t        [IcacheWays-1:0] fetch_odd_tag;

  // The low half takes the port of its parity, the high half the other one.
  always_comb begin
    fetch_even_idx = req_set[HalfHi][IcacheSetWidth-1:1];
    fetch_odd_idx  = req_set[HalfHi][IcacheSetWidth-1:1];
    if (req_need[HalfLo] && !req_set[HalfLo][0]) begin
      fetch_even_idx = req_set[HalfLo][IcacheSetWidth-1:1];
    end
    if (req_need[HalfLo] && req_set[HalfLo][0]) begin
      fetch_odd_idx = req_set[HalfLo][IcacheSetWidth-1:1];
    end
  end

  cu_icache_tags u_fetch_tags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_even_idx_i(fetch_even_idx),
      .rd_odd_idx_i (fetch_odd_idx),
      .rd_even_tag_o(fetch_even_tag),
      .rd_odd_tag_o (fetch_odd_tag),
      .wr_en_i      (fill_write),
      .wr_set_i     (fill_set),
      .wr_way_i     (fill_way),
      .wr_tag_i     (fill_line.tag)
  );

  // Tag compare
  way_mask_t [NumHalves-1:0] req_hit_way;

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      for (int w = 0; w < IcacheWays; w++) begin
        req_hit_way[h][w] = req_need[h] && valid_q[req_set[h]][w] &&
            ((req_set[h][0] ? fetch_odd_tag[w] : fetch_even_tag[w]) == req_tag[h]);
      end
    end
  end

  // Data banks
  logic [IcacheWays-1:0][NumHalves-1:0]                   bank_req;
  logic [IcacheWays-1:0][NumHalves-1:0]                   bank_we;
  set_t [ NumHalves-1:0]                                  bank_read_set;
  logic [ NumHalves-1:0]                                  bank_read;
  logic [IcacheWays-1:0][NumHalves-1:0][HalfLineBits-1:0] bank_rdata;

  // Bank half b serves whichever requested half-line has address bit 5 equal to b.
  // The banks are read on every request that may come, because the handshake
  // waits on the micro-op cache's hit. Fills already yield to such a request.
  always_comb begin
    for (int b = 0; b < NumHalves; b++) begin
      bank_read[b]     = 1'b0;
      bank_read_set[b] = req_set[HalfHi];
      if (req_need[HalfHi] && (32'(req_upper[HalfHi]) == b)) begin
        bank_read[b] = fetch_may_accept;
      end
      if (req_need[HalfLo] && (32'(req_upper[HalfLo]) == b)) begin
        bank_read[b]     = fetch_may_accept;
        bank_read_set[b] = req_set[HalfLo];
      end
    end
  end

  for (genvar w = 0; w < IcacheWays; w++) begin : gen_bank_way
    for (genvar b = 0; b < NumHalves; b++) begin : gen_bank_half
      assign bank_we[w][b]  = fill_write && (fill_way == way_t'(w));
      assign bank_req[w][b] = bank_read[b] || bank_we[w][b];

      cu_ram_1p #(
          .Depth(IcacheSets),
          .Width(HalfLineBits)
      ) u_bank (
          .clk_i  (clk_i),
          .req_i  (bank_req[w][b]),
          .we_i   (bank_we[w][b]),
          .addr_i (bank_we[w][b] ? fill_set : bank_read_set[b]),
          .wdata_i(fill_data[b*HalfLineBits+:HalfLineBits]),
          .rdata_o(bank_rdata[w][b])
      );
    end
  end

  // Way select
  logic [NumHalves-1:0][HalfLineBits-1:0] hit_data;

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      hit_data[h] = '0;
      for (int w = 0; w < IcacheWays; w++) begin
        hit_data[h] = hit_data[h] |
            ({HalfLineBits{demand_q[h].hit_way[w]}} & bank_rdata[w][demand_q[h].upper]);
      end
    end
  end

  // Response
  // The requester raises fetch_flush_i only in cycles without a response, and
  // looks at fetch_resp_valid_o to decide, so the flush must not gate it. A
  // response that repeats a kill waits out a cycle that a fill has stolen,
  // because both need kill port 0 and the fill may wait no longer.
  logic resp_hold;

  assign resp_hold = fill_steal_q && (demand_q[HalfLo].stale || demand_q[HalfHi].stale);
  assign fetch_resp_valid_o = demand_valid_q && demand_done && !resp_hold;

  always_comb begin
    fetch_resp_o.data_lo = demand_first_q ? hit_data[HalfLo] : demand_data_q[HalfLo];
    fetch_resp_o.data_hi = demand_first_q ? hit_data[HalfHi] : demand_data_q[HalfHi];
    fetch_resp_o.err_lo  = demand_q[HalfLo].err;
    fetch_resp_o.err_hi  = demand_q[HalfHi].err;
    fetch_resp_o.way_lo  = way_encode(demand_q[HalfLo].hit_way);
    fetch_resp_o.way_hi  = way_encode(demand_q[HalfHi].hit_way);
  end

  // MSHR lookup and allocation
  line_addr_t pf_line;

  assign pf_line = line_addr_t'(pf_line_i);

  line_addr_t [NumHalves-1:0] lookup_line;
  logic       [NumHalves-1:0] lookup_live;
  logic       [NumHalves-1:0] lookup_stale;
  logic       [NumHalves-1:0] want_alloc;
  logic       [NumHalves-1:0] alloc_half;
  logic                       alloc_valid;
  logic                       alloc_ready;
  line_addr_t                 alloc_line;
  logic                       demand_alloc;

  for (genvar h = 0; h < NumHalves; h++) begin : gen_lookup
    assign lookup_line[h] = demand_q[h].line;
    assign want_alloc[h]  = demand_valid_q && !demand_q[h].done && !fetch_flush_i &&
        !lookup_live[h] && !lookup_stale[h];
  end

  // A half waiting on a stale MSHR allocates again once that MSHR has drained,
  // because the AXI side never carries two requests for one line.
  assign alloc_half[HalfLo] = want_alloc[HalfLo] && alloc_ready;
  assign alloc_half[HalfHi] = want_alloc[HalfHi] && !want_alloc[HalfLo] && alloc_ready;
  assign demand_alloc = |want_alloc;
  assign alloc_line         = demand_alloc ? (want_alloc[HalfLo] ? demand_q[HalfLo].line :
                                                               demand_q[HalfHi].line) : pf_line;

  // Probe port
  logic                        inval_fire;
  line_addr_t                  inval_line;
  set_t                        inval_set;
  line_addr_t                  probe_line;
  tag_t       [IcacheWays-1:0] probe_even_tag;
  tag_t       [IcacheWays-1:0] probe_odd_tag;
  way_mask_t                   probe_hit_way;
  way_mask_t                   inval_match;

  assign inval_ready_o = live_q && !stale_resp;
  assign inval_fire    = inval_valid_i && inval_ready_o;
  assign inval_line    = inval_addr_i[PaddrWidth-1:LineOffsetWidth];
  assign inval_set     = inval_line.set;

  // An invalidation takes the port from the prefetcher, which then waits.
  assign probe_line    = inval_valid_i ? inval_line : pf_line;

  cu_icache_tags u_probe_tags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_even_idx_i(probe_line.set[IcacheSetWidth-1:1]),
      .rd_odd_idx_i (probe_line.set[IcacheSetWidth-1:1]),
      .rd_even_tag_o(probe_even_tag),
      .rd_odd_tag_o (probe_odd_tag),
      .wr_en_i      (fill_write),
      .wr_set_i     (fill_set),
      .wr_way_i     (fill_way),
      .wr_tag_i     (fill_line.tag)
  );

  always_comb begin
    for (int w = 0; w < IcacheWays; w++) begin
      probe_hit_way[w] = valid_q[probe_line.set][w] &&
          ((probe_line.set[0] ? probe_odd_tag[w] : probe_even_tag[w]) == probe_line.tag);
    end
  end

  assign inval_match = inval_fire ? probe_hit_way : '0;

  // Prefetch filter: a line that is present or has an MSHR is dropped, and
  // otherwise it takes an MSHR when demand does not want one this cycle.
  logic pf_probe;
  logic pf_inflight;
  logic pf_room;
  logic pf_drop;

  assign pf_probe    = pf_valid_i && live_q && !inval_valid_i;
  assign pf_drop     = pf_probe && ((|probe_hit_way) || pf_inflight);
  assign pf_issue_o  = pf_probe && !pf_drop && !demand_alloc && pf_room && alloc_ready;
  assign pf_ready_o  = pf_drop || pf_issue_o;
  assign alloc_valid = demand_alloc || pf_issue_o;

  // MSHR file and AXI side
  cu_icache_mshr u_mshr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_line_i   (lookup_line),
      .lookup_live_o   (lookup_live),
      .lookup_stale_o  (lookup_stale),
      .alloc_valid_i   (alloc_valid),
      .alloc_ready_o   (alloc_ready),
      .alloc_line_i    (alloc_line),
      .alloc_prefetch_i(!demand_alloc),
      .prefetch_room_o (pf_room),
      .probe_line_i    (pf_line),
      .probe_match_o   (pf_inflight),
      .inval_valid_i   (inval_fire),
      .inval_line_i    (inval_line),
      .fencei_i        (fencei_i),
      .fill_valid_o    (fill_valid),
      .fill_line_o     (fill_line),
      .fill_data_o     (fill_data),
      .fill_err_o      (fill_err),
      .fill_stale_o    (fill_stale),
      .fill_fenced_o   (fill_fenced),
      .fill_done_i     (fill_go),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_ar_o      (m_axi_ar_o),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .m_axi_r_i       (m_axi_r_i)
  );

  // Fill write
  way_mask_t fill_set_valid;

  // The fill yields to a request that may come this cycle rather than to the
  // handshake, because the request waits on the micro-op cache's hit and the
  // fill drives the kills, the LRU and the valid bits.
  assign fill_install = fill_valid && !fill_stale && !fill_err;
  assign fill_go = fill_valid && (!fill_install || (!fetch_may_accept && !stale_resp));
  assign fill_write = fill_install && fill_go;
  assign fill_set = fill_line.set;
  assign fill_set_valid = valid_q[fill_set];
  assign fill_way = (&fill_set_valid) ? lru_victim(lru_q[fill_set]) : first_way(~fill_set_valid);

  // After FillWaitCycles refused cycles the fill takes the next cycle from fetch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_wait_q  <= '0;
      fill_steal_q <= 1'b0;
    end else if (fill_install && !fill_go) begin
      fill_wait_q  <= fill_wait_q + 1'b1;
      fill_steal_q <= (fill_wait_q >= FillWaitWidth'(FillWaitCycles - 1));
    end else begin
      fill_wait_q  <= '0;
      fill_steal_q <= 1'b0;
    end
  end

  // Valid bits
  way_mask_t [IcacheSets-1:0] valid_set;
  way_mask_t [IcacheSets-1:0] valid_clear;

  // Kills for the micro-op cache's inclusion
  logic [KillPorts-1:0] kill_valid;
  set_t [KillPorts-1:0] kill_set;
  way_t [KillPorts-1:0] kill_way;

  assign kill_valid[0] = fill_write && fill_set_valid[fill_way];
  assign kill_set[0] = fill_set;
  assign kill_way[0] = fill_way;
  assign kill_valid[1] = |inval_match;
  assign kill_set[1] = inval_set;
  assign kill_way[1] = way_encode(inval_match);

  // A response whose bytes were read from a line that has been removed since
  // repeats the kill of that line, because the slow path only watches the
  // kills from the response cycle on. No fill installs and no invalidation is
  // taken in that cycle, so both ports are free.
  assign stale_resp = fetch_resp_valid_o && (demand_q[HalfLo].stale || demand_q[HalfHi].stale);

  always_comb begin
    kill_valid_o = kill_valid;
    kill_set_o   = kill_set;
    kill_way_o   = kill_way;
    if (stale_resp) begin
      for (int h = 0; h < NumHalves; h++) begin
        kill_valid_o[h] = demand_q[h].stale;
        kill_set_o[h]   = demand_q[h].line.set;
        kill_way_o[h]   = way_encode(demand_q[h].hit_way);
      end
    end
  end

  always_comb begin
    valid_set   = '0;
    valid_clear = '0;
    if (fill_write) valid_set[fill_set][fill_way] = 1'b1;
    valid_clear[inval_set] = inval_match;
    if (fencei_i) valid_clear = '1;
    valid_d = (valid_q | valid_set) & ~valid_clear;
  end

  // Replacement state
  always_comb begin
    lru_d = lru_q;
    for (int h = 0; h < NumHalves; h++) begin
      if (demand_valid_q && demand_first_q && (|demand_q[h].hit_way)) begin
        lru_d[demand_q[h].line.set] =
            lru_touch(lru_d[demand_q[h].line.set], way_encode(demand_q[h].hit_way));
      end
    end
    if (fill_write) lru_d[fill_set] = lru_touch(lru_d[fill_set], fill_way);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      lru_q   <= '0;
    end else begin
      valid_q <= valid_d;
      lru_q   <= lru_d;
    end
  end

  // Demand update
  // A half that waited on a live MSHR was accepted before any later
  // invalidation of its line, so it still takes that fill when the fill has
  // gone stale, and the line is not installed. Without this, a line
  // invalidated during each of its fills would never be fetched. A fill made
  // stale by fence.i serves nobody, and the half sends its line again.
  logic [NumHalves-1:0] fill_forward;
  logic [NumHalves-1:0] bind_half;
  logic [NumHalves-1:0] accept_killed;
  logic [NumHalves-1:0] held_killed;

  for (genvar h = 0; h < NumHalves; h++) begin : gen_forward
    assign fill_forward[h] = fill_go && demand_valid_q && !demand_q[h].done &&
        (demand_q[h].line == fill_line) &&
        (!fill_stale || (demand_q[h].bound && !fill_fenced));
    assign bind_half[h] = demand_valid_q && !demand_q[h].done && !fetch_flush_i &&
        (lookup_live[h] || alloc_half[h]);

    // the line a half read is removed in the handshake cycle or while the half waits
    assign accept_killed[h] = kill_valid[1] && (kill_set[1] == req_set[h]) &&
        (|(inval_match & req_hit_way[h]));
    always_comb begin
      way_t held_way;
      held_way = way_encode(demand_q[h].hit_way);
      held_killed[h] = 1'b0;
      for (int k = 0; k < KillPorts; k++) begin
        if (kill_valid[k] && demand_q[h].done && (|demand_q[h].hit_way) &&
            (kill_set[k] == demand_q[h].line.set) && (kill_way[k] == held_way)) begin
          held_killed[h] = 1'b1;
        end
      end
    end
  end

  // Only the two valid bits wait for the handshake. The rest of the demand
  // register loads on every request that may come, because the handshake
  // waits on the micro-op cache's hit, and the register is free whenever the
  // cache is ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_valid_q <= 1'b0;
      demand_first_q <= 1'b0;
    end else begin
      demand_valid_q <= fetch_accept || (demand_valid_q && !fetch_resp_valid_o && !fetch_flush_i);
      demand_first_q <= fetch_accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_same_line_q <= 1'b0;
      demand_q           <= '0;
    end else begin
      if (fetch_may_accept) begin
        demand_same_line_q <= req_line[HalfLo] == req_line[HalfHi];
        for (int h = 0; h < NumHalves; h++) begin
          demand_q[h].need    <= req_need[h];
          demand_q[h].line    <= req_line[h];
          demand_q[h].upper   <= req_upper[h];
          demand_q[h].hit_way <= req_hit_way[h];
          demand_q[h].done    <= !req_need[h] || (|req_hit_way[h]);
          demand_q[h].err     <= 1'b0;
          demand_q[h].bound   <= 1'b0;
          demand_q[h].stale   <= accept_killed[h];
        end
      end else begin
        for (int h = 0; h < NumHalves; h++) begin
          if (fill_forward[h]) begin
            demand_q[h].done    <= 1'b1;
            demand_q[h].err     <= fill_err;
            demand_q[h].hit_way <= way_mask_t'(1) << fill_way;
            demand_q[h].stale   <= fill_stale;
          end
          if (bind_half[h]) demand_q[h].bound <= 1'b1;
          if (demand_valid_q && held_killed[h]) demand_q[h].stale <= 1'b1;
        end
      end
    end
  end

  // Half-lines that hit are kept before the next read of their bank.
  always_ff @(posedge clk_i) begin
    for (int h = 0; h < NumHalves; h++) begin
      if (demand_first_q && demand_q[h].done) begin
        demand_data_q[h] <= hit_data[h];
      end else if (fill_forward[h]) begin
        demand_data_q[h] <= fill_data[32'(demand_q[h].upper)*HalfLineBits+:HalfLineBits];
      end
    end
  end

  // Miss and stall events
  // Misses are counted in the cycle after the handshake, the one in which a
  // hit would have been answered, from registers only.
  logic lo_missed;
  logic hi_missed;

  assign lo_missed = demand_first_q && !demand_q[HalfLo].done;
  assign hi_missed = demand_first_q && !demand_q[HalfHi].done &&
      !(demand_same_line_q && !demand_q[HalfLo].done);
  assign ev_miss_o = MissCountWidth'(lo_missed) + MissCountWidth'(hi_missed);
  assign ev_stall_o = demand_valid_q && !demand_done;

  // Assertions
  `CU_ASSERT_KNOWN(ReqValidKnown, fetch_req_valid_i)
  `CU_ASSERT_KNOWN(MayValidKnown, fetch_may_valid_i)
  `CU_ASSERT(ReqWithinMayValid, fetch_req_valid_i |-> fetch_may_valid_i)
  `CU_ASSERT_KNOWN(RespValidKnown, fetch_resp_valid_o)
  `CU_ASSERT_KNOWN(ReadyKnown, fetch_req_ready_o)
  `CU_ASSERT_KNOWN(FlushKnown, fetch_flush_i)
  `CU_ASSERT_KNOWN(InvalValidKnown, inval_valid_i)
  `CU_ASSERT_KNOWN(FenceiKnown, fencei_i)
  `CU_ASSERT(ReqKnown, fetch_accept |-> !$isunknown(fetch_req_i))
  `CU_ASSERT(RespDataKnown, fetch_resp_valid_o |-> !$isunknown({fetch_resp_o.err_lo,
                                                                fetch_resp_o.err_hi}))
  `CU_ASSERT(NoFlushWithResp, !(fetch_flush_i && fetch_resp_valid_o))

  // every response answers the one accepted request, so at most one is open
  `CU_ASSERT(RespNeedsRequest, fetch_resp_valid_o |-> demand_valid_q)
  `CU_ASSERT(OneOpenRequest,
             fetch_accept |-> (!demand_valid_q || fetch_resp_valid_o || fetch_flush_i))
  `CU_ASSERT(ReadyLowWhileWaiting, (demand_valid_q && !demand_done) |-> !fetch_req_ready_o)
  `CU_ASSERT(
      HalvesAdjacent,
      (fetch_accept && fetch_req_i.need_lo && fetch_req_i.need_hi) |-> ((req_upper[HalfLo] != req_upper[HalfHi]) && (req_upper[HalfLo] ? (req_set[HalfHi] == set_t'(req_set[HalfLo] + 1'b1)) : (req_line[HalfHi] == req_line[HalfLo]))))

  for (genvar h = 0; h < NumHalves; h++) begin : gen_half_asserts
    `CU_ASSERT(HitWayOnehot, fetch_accept |-> $onehot0(req_hit_way[h]))
  end
  `CU_ASSERT_ONEHOT0(ProbeOnehot, inval_match)

  `CU_ASSERT(FillNotDuringRead, !(fill_write && fetch_accept))
  `CU_ASSERT(ClearBeatsWrite, 1'b1 |=> ((valid_q & $past(valid_clear)) == '0))
  `CU_ASSERT(StaleNotInstalled, (fill_valid && fill_stale) |-> !fill_write)
  `CU_ASSERT(FillWaitBounded, fill_install |-> (fill_wait_q <= FillWaitWidth'(FillWaitCycles)))
  // no read goes out for a line that the cache holds
`ifndef CU_SYNTHESIS
  logic ar_line_present;

  always_comb begin
    line_addr_t ar_line;
    tag_t       way_tag;
    ar_line = m_axi_ar_o.addr[PaddrWidth-1:LineOffsetWidth];
    ar_line_present = 1'b0;
    for (int w = 0; w < IcacheWays; w++) begin
      way_tag = ar_line.set[0] ? u_fetch_tags.odd_q[w][ar_line.set[IcacheSetWidth-1:1]] :
          u_fetch_tags.even_q[w][ar_line.set[IcacheSetWidth-1:1]];
      if (valid_q[ar_line.set][w] && (way_tag == ar_line.tag)) ar_line_present = 1'b1;
    end
  end

  `CU_ASSERT(NoReadForPresentLine, (m_axi_arvalid_o && m_axi_arready_i) |-> !ar_line_present)
`endif
  `CU_ASSERT(PrefetchNotPresent, pf_issue_o |-> !(|probe_hit_way) && !pf_inflight)
  `CU_ASSERT(PrefetchYieldsToInval, pf_ready_o |-> !inval_valid_i)
  `CU_ASSERT(FencedFillNotForwarded, (fill_go && fill_fenced) |-> !(|fill_forward))
  `CU_ASSERT(StaleRespAlone, stale_resp |-> (!fill_write && !inval_fire))
  `CU_ASSERT(StaleRespKills, stale_resp |-> (|kill_valid_o))
  `CU_ASSERT(HeldRespFollows,
             (demand_valid_q && demand_done && resp_hold && !fetch_flush_i) |=> fetch_resp_valid_o)
  `CU_COVER(StaleRespHeld, demand_valid_q && demand_done && resp_hold)
  `CU_COVER(FillStealsCycle, fill_steal_q && fill_write)
  `CU_COVER(FillWaitsOnMayValid, fill_install && !fill_go && !fetch_req_valid_i)
  `CU_COVER(InvalMeetsFill, inval_fire && fill_valid && (fill_line.set == inval_set))
  `CU_COVER(StaleFillServesDemand, fill_go && fill_stale && (|fill_forward))
  `CU_COVER(KillDuringHandshake, fetch_accept && (|accept_killed))
  `CU_COVER(KillWhileWaiting, demand_valid_q && !demand_done && (|held_killed))
  `CU_COVER(PrefetchMeetsInval, pf_valid_i && inval_valid_i)

endmodule
