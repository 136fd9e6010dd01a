`include "cu_assert.svh"

// Writes closed windows into the micro-op cache. We read the tags of the
// window's bank row, drop the window's chains that disagree with the fill on
// instruction starts, trim the parts that remaining chains already hold, pack
// the rest into up to three lines and pick their ways, evicting the window's
// least recently used chains past three lines. Each of these steps is a stage
// that holds one window, and a row is never in two stages at once, so every
// plan sees the row as the previous write left it.
module cu_uc_fill_write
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

    input  logic         window_valid_i,
    input  fill_window_t window_i,
    output logic         window_pop_o,

    output logic      hold_valid_o,
    output ring_ptr_t hold_ptr_o,
    output ring_ptr_t read_ptr_o,
    input  uc_line_t  read_line_i,

    output logic        tag_req_valid_o,
    output uc_index_t   tag_req_o,
    input  logic        tag_req_ready_i,
    input  logic        tag_rsp_valid_i,
    input  uc_tag_rsp_t tag_rsp_i,

    output logic    inv_valid_o,
    output uc_inv_t inv_o,

    output logic        wr_valid_o,
    output uc_fill_wr_t wr_o,
    input  logic        wr_ready_i,

    output uc_index_t lru_index_o,
    input  lru_age_t  lru_age_i,
    output logic      lru_write_valid_o
);

  localparam int unsigned Lines = UcMaxWindowLines;
  localparam int unsigned UopCntWidth = WindowUopCntWidth;

  typedef logic [UcWays-1:0] way_mask_t;
  // micro-ops of the window before each parcel
  typedef logic [UcWindowParcels:0][UopCntWidth-1:0] cum_t;
  // for a line starting at each parcel, where the next line must start
  typedef logic [UcWindowParcels:0][UcEndWidth-1:0] cut_t;

  // running counts stop at parcel 16, which never starts an instruction
  function automatic logic [UcEndWidth-1:0] parcel_cap(logic [UcEndWidth-1:0] parcel);
    return (parcel > UcEndWidth'(UcWindowParcels)) ? UcEndWidth'(UcWindowParcels) : parcel;
  endfunction

  function automatic logic killed(fill_window_t window);
    return window_killed(window, kill_valid_i, kill_set_i, kill_way_i);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  // tag read request, held until granted
  logic                                            req_valid_q;
  logic                                            req_dead_q;
  fill_window_t                                    req_window_q;
  // granted, response next cycle
  logic                                            wait_valid_q;
  fill_window_t                                    wait_window_q;
  logic                                            rsp_expect_q;
  // response
  logic                                            read_valid_q;
  fill_window_t                                    read_window_q;
  uc_tag_rsp_t                                     read_rsp_q;
  // lines of the window and their agreement with the fill
  logic                                            check_valid_q;
  fill_window_t                                    check_window_q;
  way_mask_t                                       check_ways_q;
  way_mask_t                                       check_lines_q;
  way_mask_t                                       check_clash_q;
  way_mask_t    [      UcWays-1:0]                 check_adj_q;
  logic         [      UcWays-1:0][UcEndWidth-1:0] check_lo_q;
  logic         [      UcWays-1:0][UcEndWidth-1:0] check_hi_q;
  cum_t                                            check_cum_q;
  // trimmed fill
  logic                                            pack_valid_q;
  fill_window_t                                    pack_window_q;
  way_mask_t                                       pack_ways_q;
  way_mask_t                                       pack_keep_q;
  way_mask_t                                       pack_remove_q;
  way_mask_t    [      UcWays-1:0]                 pack_conn_q;
  logic         [  UcEndWidth-1:0]                 pack_lo_q;
  logic         [  UcEndWidth-1:0]                 pack_hi_q;
  logic                                            pack_empty_q;
  cum_t                                            pack_cum_q;
  cut_t                                            pack_next_cut_q;
  // packed lines
  logic                                            plan_valid_q;
  fill_window_t                                    plan_window_q;
  way_mask_t                                       plan_ways_q;
  way_mask_t                                       plan_keep_q;
  way_mask_t                                       plan_remove_q;
  way_mask_t    [      UcWays-1:0]                 plan_conn_q;
  logic         [LineCntWidth-1:0]                 plan_lines_q;
  fill_line_t   [       Lines-1:0]                 plan_line_q;
  // lines whose ways are still to be picked
  logic                                            pick_valid_q;
  fill_window_t                                    pick_window_q;
  way_mask_t                                       pick_ways_q;
  way_mask_t                                       pick_kept_q;
  way_mask_t                                       pick_freed_q;
  lru_age_t                                        pick_age_q;
  logic         [LineCntWidth-1:0]                 pick_lines_q;
  fill_line_t   [       Lines-1:0]                 pick_line_q;
  // line writes
  logic                                            write_busy_q;
  logic                                            write_inv_q;
  fill_window_t                                    write_window_q;
  way_mask_t                                       write_kill_ways_q;
  logic         [LineCntWidth-1:0]                 write_lines_q;
  logic         [LineCntWidth-1:0]                 write_idx_q;
  fill_line_t   [       Lines-1:0]                 write_line_q;

  // ---------------------------------------------------------------------------
  // Flow
  // ---------------------------------------------------------------------------
  logic                                            req_grant;
  logic                                            write_grant;
  logic                                            write_last;
  logic                                            write_free;
  logic                                            plan_skip;
  logic                                            plan_adv;
  logic                                            pick_adv;
  logic                                            pack_adv;
  logic                                            check_adv;
  logic                                            read_adv;
  logic                                            req_load;

  assign tag_req_valid_o = req_valid_q;
  assign tag_req_o = window_index(req_window_q.addr);
  assign req_grant = req_valid_q && tag_req_ready_i;

  assign write_grant = wr_valid_o && wr_ready_i;
  assign write_last = write_idx_q == write_lines_q - 1'b1;
  assign write_free = !write_busy_q || (write_grant && write_last);
  assign pick_adv = pick_valid_q && write_free;
  assign plan_adv = plan_valid_q && (plan_skip || !pick_valid_q || pick_adv);
  assign pack_adv = pack_valid_q && (!plan_valid_q || plan_adv);
  assign check_adv = check_valid_q && (!pack_valid_q || pack_adv);
  assign read_adv = read_valid_q && (!check_valid_q || check_adv);

  // A new window takes the request stage only when its row is in no stage and
  // the stages after the grant have room for its response.
  logic hazard;
  logic [3:0] in_flight;
  uc_index_t load_index;

  always_comb begin
    load_index = window_index(window_i.addr);
    hazard = (req_valid_q && window_index(req_window_q.addr) == load_index) ||
        (wait_valid_q && window_index(wait_window_q.addr) == load_index) ||
        (read_valid_q && window_index(read_window_q.addr) == load_index) ||
        (check_valid_q && window_index(check_window_q.addr) == load_index) ||
        (pack_valid_q && window_index(pack_window_q.addr) == load_index) ||
        (plan_valid_q && window_index(plan_window_q.addr) == load_index) ||
        (pick_valid_q && window_index(pick_window_q.addr) == load_index) ||
        (write_busy_q && window_index(write_window_q.addr) == load_index);
    in_flight = 4'(wait_valid_q) + 4'(read_valid_q) + 4'(check_valid_q) + 4'(pack_valid_q) +
        4'(plan_valid_q) + 4'(pick_valid_q) + 4'(write_busy_q) + 4'(req_valid_q && !req_dead_q);
    req_load = window_valid_i && (!req_valid_q || req_grant) && !hazard && !flush_i &&
        in_flight <= 4'(FillInFlight);
  end

  assign window_pop_o = req_load;

  // ---------------------------------------------------------------------------
  // Check: the window's lines and whether they agree with the fill
  // ---------------------------------------------------------------------------
  way_mask_t                              chk_lines;
  way_mask_t                              chk_clash;
  way_mask_t [UcWays-1:0]                 chk_adj;
  logic      [UcWays-1:0][UcEndWidth-1:0] chk_lo;
  logic      [UcWays-1:0][UcEndWidth-1:0] chk_hi;
  logic                                   chk_overlap;

  always_comb begin
    logic [UcEndWidth-1:0] fill_lo;
    logic [UcEndWidth-1:0] fill_hi;
    fill_lo = {1'b0, read_window_q.first};
    fill_hi = read_window_q.last_end;
    for (int w = 0; w < UcWays; w++) begin
      logic [UcEndWidth-1:0] lo;
      logic [UcEndWidth-1:0] hi;
      logic overlap;
      lo = {1'b0, read_rsp_q.tags[w].first};
      hi = read_rsp_q.tags[w].last_end;
      chk_lo[w] = lo;
      chk_hi[w] = hi;
      chk_lines[w] = read_rsp_q.valid[w] &&
          read_rsp_q.tags[w].ptag == window_ptag(read_window_q.addr);
      overlap = lo < fill_hi && fill_lo < hi;
      chk_clash[w] = chk_lines[w] && overlap &&
          (((read_rsp_q.tags[w].starts ^ read_window_q.starts) &
            parcel_mask((lo > fill_lo) ? lo : fill_lo, (hi < fill_hi) ? hi : fill_hi)) != '0);
    end
    chk_overlap = 1'b0;
    for (int w = 0; w < UcWays; w++) begin
      for (int v = 0; v < UcWays; v++) begin
        chk_adj[w][v] = (w != v) && chk_lines[w] && chk_lines[v] && chk_hi[w] == chk_lo[v];
        if (w != v && chk_lines[w] && chk_lines[v] && chk_lo[w] < chk_hi[v] &&
            chk_lo[v] < chk_hi[w]) begin
          chk_overlap = 1'b1;
        end
      end
    end
  end

  // Micro-ops of the window before each parcel, which the pack step needs for
  // its line cuts and ring offsets
  cum_t chk_cum;

  always_comb begin
    logic [UopCntWidth-1:0] running;
    running = '0;
    for (int p = 0; p <= UcWindowParcels; p++) begin
      chk_cum[p] = running;
      if (p < UcWindowParcels && read_window_q.starts[p]) begin
        running = running + (read_window_q.cracks[p] ? UopCntWidth'(2) : UopCntWidth'(1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trim: drop clashing chains, cut off what the kept chains hold
  // ---------------------------------------------------------------------------
  way_mask_t                  trm_remove;
  way_mask_t                  trm_keep;
  way_mask_t [    UcWays-1:0] trm_conn;
  logic      [UcEndWidth-1:0] trm_lo;
  logic      [UcEndWidth-1:0] trm_hi;
  logic                       trm_empty;
  way_mask_t                  trm_inside;

  // The kept lines are disjoint and their chains hold at most three lines, so
  // the head and the tail are trimmed to the far end of the one chain that
  // holds them, found through two adjacency steps rather than a search.
  always_comb begin
    logic      [UcEndWidth-1:0]                 lo;
    logic      [UcEndWidth-1:0]                 hi;
    way_mask_t [    UcWays-1:0]                 next;
    way_mask_t [    UcWays-1:0]                 prev;
    logic      [    UcWays-1:0][UcEndWidth-1:0] end_one;
    logic      [    UcWays-1:0][UcEndWidth-1:0] start_one;
    logic      [    UcWays-1:0][UcEndWidth-1:0] chain_end;
    logic      [    UcWays-1:0][UcEndWidth-1:0] chain_start;
    way_mask_t                                  holds_lo;
    way_mask_t                                  holds_hi;

    for (int w = 0; w < UcWays; w++) begin
      for (int v = 0; v < UcWays; v++) begin
        trm_conn[w][v] = check_adj_q[w][v] || check_adj_q[v][w];
      end
    end

    // whole chains go with a clashing line
    trm_remove = check_clash_q;
    for (int step = 0; step < Lines - 1; step++) begin
      way_mask_t grown;
      grown = trm_remove;
      for (int w = 0; w < UcWays; w++) begin
        for (int v = 0; v < UcWays; v++) begin
          if (trm_remove[v] && trm_conn[v][w]) grown[w] = 1'b1;
        end
      end
      trm_remove = grown;
    end
    trm_keep = check_lines_q & ~trm_remove;

    // chain ends one and two lines on
    for (int w = 0; w < UcWays; w++) begin
      for (int v = 0; v < UcWays; v++) begin
        next[w][v] = trm_keep[v] && check_adj_q[w][v];
        prev[w][v] = trm_keep[v] && check_adj_q[v][w];
      end
    end
    for (int w = 0; w < UcWays; w++) begin
      end_one[w]   = (next[w] == '0) ? check_hi_q[w] : '0;
      start_one[w] = (prev[w] == '0) ? check_lo_q[w] : '0;
      for (int v = 0; v < UcWays; v++) begin
        if (next[w][v]) end_one[w] = end_one[w] | check_hi_q[v];
        if (prev[w][v]) start_one[w] = start_one[w] | check_lo_q[v];
      end
    end
    for (int w = 0; w < UcWays; w++) begin
      chain_end[w]   = (next[w] == '0) ? check_hi_q[w] : '0;
      chain_start[w] = (prev[w] == '0) ? check_lo_q[w] : '0;
      for (int v = 0; v < UcWays; v++) begin
        if (next[w][v]) chain_end[w] = chain_end[w] | end_one[v];
        if (prev[w][v]) chain_start[w] = chain_start[w] | start_one[v];
      end
    end

    // covered head and tail
    lo = {1'b0, check_window_q.first};
    hi = check_window_q.last_end;
    for (int w = 0; w < UcWays; w++) begin
      holds_lo[w] = trm_keep[w] && check_lo_q[w] <= lo && lo < check_hi_q[w];
      holds_hi[w] = trm_keep[w] && check_lo_q[w] < hi && hi <= check_hi_q[w];
    end
    trm_lo = (holds_lo == '0) ? lo : '0;
    trm_hi = (holds_hi == '0) ? hi : '0;
    for (int w = 0; w < UcWays; w++) begin
      if (holds_lo[w]) trm_lo = trm_lo | chain_end[w];
      if (holds_hi[w]) trm_hi = trm_hi | chain_start[w];
    end

    // A kept chain that sits inside what is left agrees with the fill there, so
    // we remove it and write its parcels again with the fill. Dropping the fill
    // instead would lose the window on every pass, because the chain stays.
    for (int w = 0; w < UcWays; w++) begin
      trm_inside[w] = trm_keep[w] && check_lo_q[w] < trm_hi && trm_lo < check_hi_q[w];
    end
    trm_empty = !(trm_lo < trm_hi);
  end

  // A line ends before the first instruction that would take it past eight
  // micro-ops, so a cracked pair never splits. Where that is depends only on
  // the window and the line's first parcel, so we find it for every parcel
  // here, beside the trim, and the pack step only follows the table.
  cut_t trm_next_cut;

  always_comb begin
    for (int q = 0; q <= UcWindowParcels; q++) begin
      logic found;
      trm_next_cut[q] = '1;
      found = 1'b0;
      for (int p = q; p < UcWindowParcels; p++) begin
        if (!found && check_window_q.starts[p] &&
            check_cum_q[p+1] - check_cum_q[q] > UopCntWidth'(UcLineUops)) begin
          trm_next_cut[q] = UcEndWidth'(p);
          found = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pack: cut what is left into lines of up to eight micro-ops
  // ---------------------------------------------------------------------------
  logic       [LineCntWidth-1:0] pck_lines;
  fill_line_t [       Lines-1:0] pck_line;

  function automatic logic [UcEndWidth-1:0] next_cut(logic [UcEndWidth-1:0] first);
    logic [UcEndWidth-1:0] next;
    next = pack_next_cut_q[parcel_cap(first)];
    return (next < pack_hi_q) ? next : pack_hi_q;
  endfunction

  always_comb begin
    logic [Lines:0][UcEndWidth-1:0] cut;

    cut[0] = pack_lo_q;
    cut[1] = next_cut(cut[0]);
    cut[2] = next_cut(cut[1]);
    cut[3] = next_cut(cut[2]);

    pck_lines = '0;
    if (!pack_empty_q) begin
      pck_lines = (cut[1] >= pack_hi_q) ? 2'd1 : (cut[2] >= pack_hi_q) ? 2'd2 : 2'd3;
    end
    for (int j = 0; j < Lines; j++) begin
      pck_line[j].way      = '0;
      pck_line[j].offset   = pack_cum_q[parcel_cap(cut[j])];
      pck_line[j].first    = cut[j][UcParcelWidth-1:0];
      pck_line[j].last_end = cut[j+1];
      pck_line[j].starts   = pack_window_q.starts & parcel_mask(cut[j], cut[j+1]);
      pck_line[j].cracks   = pack_window_q.cracks & parcel_mask(cut[j], cut[j+1]);
    end
  end

  assign plan_skip = plan_lines_q == '0;

  // ---------------------------------------------------------------------------
  // Plan: evict least recently used chains past three lines
  // ---------------------------------------------------------------------------
  way_mask_t pln_evict;
  way_mask_t pln_kept;

  assign lru_index_o = window_index(plan_window_q.addr);

  always_comb begin
    way_mask_t                  kept;
    way_mask_t [    UcWays-1:0] chain;
    way_mask_t                  newest;
    way_mask_t                  victim;
    logic      [LineCntWidth:0] held;
    logic                       oldest;

    oldest = 1'b0;
    kept = plan_keep_q;
    pln_evict = '0;
    for (int step = 0; step < Lines; step++) begin
      held = '0;
      for (int w = 0; w < UcWays; w++) held = held + (LineCntWidth + 1)'(kept[w]);
      // chains of up to three lines are connected in two steps
      for (int w = 0; w < UcWays; w++) begin
        chain[w] = '0;
        chain[w][w] = kept[w];
        for (int v = 0; v < UcWays; v++) begin
          if (kept[w] && kept[v] && plan_conn_q[w][v]) chain[w][v] = 1'b1;
          for (int u = 0; u < UcWays; u++) begin
            if (kept[w] && kept[u] && plan_conn_q[w][v] && plan_conn_q[v][u]) chain[w][u] = 1'b1;
          end
        end
      end
      // a chain is as recent as its newest line
      for (int w = 0; w < UcWays; w++) begin
        newest[w] = kept[w];
        for (int v = 0; v < UcWays; v++) begin
          if (chain[w][v] && v != w && lru_older(lru_age_i, w, v)) newest[w] = 1'b0;
        end
      end
      victim = '0;
      if (held + (LineCntWidth + 1)'(plan_lines_q) > (LineCntWidth + 1)'(Lines)) begin
        for (int w = 0; w < UcWays; w++) begin
          oldest = newest[w];
          for (int v = 0; v < UcWays; v++) begin
            if (newest[v] && v != w && !lru_older(lru_age_i, w, v)) oldest = 1'b0;
          end
          if (oldest) victim = chain[w];
        end
      end
      pln_evict |= victim;
      kept &= ~victim;
    end
    pln_kept = kept;
  end

  // ---------------------------------------------------------------------------
  // Pick: the way of each new line
  // ---------------------------------------------------------------------------
  way_mask_t              pik_inv;
  fill_line_t [Lines-1:0] pik_line;

  // The ages were read a cycle earlier, for the eviction. A touch in between
  // only changes which other way is called least recently used.
  always_comb begin
    way_mask_t picked;
    way_mask_t free;
    way_mask_t avail;
    way_mask_t choice;
    logic      oldest;

    // invalid and freed ways first, then the least recently used other way
    free = ~pick_ways_q | pick_freed_q;
    picked = '0;
    oldest = 1'b0;
    pik_line = pick_line_q;
    for (int j = 0; j < Lines; j++) begin
      avail  = ~pick_kept_q & ~picked;
      choice = '0;
      for (int w = UcWays - 1; w >= 0; w--) begin
        if (avail[w] && free[w]) choice = way_mask_t'(1) << w;
      end
      if (choice == '0) begin
        for (int w = 0; w < UcWays; w++) begin
          oldest = avail[w];
          for (int v = 0; v < UcWays; v++) begin
            if (avail[v] && v != w && !lru_older(pick_age_q, w, v)) oldest = 1'b0;
          end
          if (oldest && choice == '0) choice[w] = 1'b1;
        end
      end
      if (j < int'(pick_lines_q)) begin
        picked |= choice;
        for (int w = 0; w < UcWays; w++) begin
          if (choice[w]) pik_line[j].way = UcWayWidth'(w);
        end
      end
    end
    pik_inv = pick_freed_q | (picked & pick_ways_q);
  end

  // ---------------------------------------------------------------------------
  // Line writes
  // ---------------------------------------------------------------------------
  fill_line_t write_line;

  assign write_line  = write_line_q[write_idx_q];
  assign read_ptr_o  = write_window_q.ring_start + FillRingPtrWidth'(write_line.offset);

  assign inv_valid_o = write_busy_q && write_inv_q && write_kill_ways_q != '0;
  assign inv_o.index = window_index(write_window_q.addr);
  assign inv_o.ways  = write_kill_ways_q;

  assign wr_valid_o  = write_busy_q;
  always_comb begin
    wr_o.index = window_index(write_window_q.addr);
    wr_o.way = write_line.way;
    wr_o.tag.ptag = window_ptag(write_window_q.addr);
    wr_o.tag.first = write_line.first;
    wr_o.tag.last_end = write_line.last_end;
    wr_o.tag.starts = write_line.starts;
    wr_o.tag.cracks = write_line.cracks;
    for (int p = 0; p < UcWindowParcels; p++) begin
      wr_o.tag.kinds[p] = write_line.starts[p] ? write_window_q.kinds[p] : BrTypeWidth'(BrNone);
    end
    wr_o.owner_way = write_window_q.owner_way;
    wr_o.next_valid     = write_window_q.next_valid &&
        write_line.last_end > UcEndWidth'(UcWindowParcels);
    wr_o.next_way = write_window_q.next_way;
    wr_o.line = read_line_i;
  end

  assign lru_write_valid_o = write_grant;

  // ---------------------------------------------------------------------------
  // Ring hold: the oldest live window's first micro-op
  // ---------------------------------------------------------------------------
  always_comb begin
    hold_valid_o = 1'b1;
    if (write_busy_q) hold_ptr_o = write_window_q.ring_start;
    else if (pick_valid_q) hold_ptr_o = pick_window_q.ring_start;
    else if (plan_valid_q) hold_ptr_o = plan_window_q.ring_start;
    else if (pack_valid_q) hold_ptr_o = pack_window_q.ring_start;
    else if (check_valid_q) hold_ptr_o = check_window_q.ring_start;
    else if (read_valid_q) hold_ptr_o = read_window_q.ring_start;
    else if (wait_valid_q) hold_ptr_o = wait_window_q.ring_start;
    else if (req_valid_q && !req_dead_q) hold_ptr_o = req_window_q.ring_start;
    else begin
      hold_valid_o = 1'b0;
      hold_ptr_o   = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q   <= 1'b0;
      req_dead_q    <= 1'b0;
      wait_valid_q  <= 1'b0;
      rsp_expect_q  <= 1'b0;
      read_valid_q  <= 1'b0;
      check_valid_q <= 1'b0;
      pack_valid_q  <= 1'b0;
      plan_valid_q  <= 1'b0;
      pick_valid_q  <= 1'b0;
      write_busy_q  <= 1'b0;
      write_inv_q   <= 1'b0;
      write_idx_q   <= '0;
    end else begin
      // request: held until granted, even once its window is dropped
      if (req_load) begin
        req_valid_q <= 1'b1;
        req_dead_q  <= killed(window_i);
      end else if (req_grant) begin
        req_valid_q <= 1'b0;
        req_dead_q  <= 1'b0;
      end else if (req_valid_q && (flush_i || killed(req_window_q))) begin
        req_dead_q <= 1'b1;
      end
      rsp_expect_q <= req_grant;
      wait_valid_q <= req_grant && !req_dead_q && !flush_i && !killed(req_window_q);

      if (wait_valid_q && tag_rsp_valid_i) begin
        read_valid_q <= !flush_i && !killed(wait_window_q);
      end else if (read_adv || flush_i || (read_valid_q && killed(read_window_q))) begin
        read_valid_q <= 1'b0;
      end

      if (read_adv) check_valid_q <= !flush_i && !killed(read_window_q);
      else if (check_adv || flush_i || (check_valid_q && killed(check_window_q))) begin
        check_valid_q <= 1'b0;
      end

      if (check_adv) pack_valid_q <= !flush_i && !killed(check_window_q);
      else if (pack_adv || flush_i || (pack_valid_q && killed(pack_window_q))) begin
        pack_valid_q <= 1'b0;
      end

      if (pack_adv) plan_valid_q <= !flush_i && !killed(pack_window_q);
      else if (plan_adv || flush_i || (plan_valid_q && killed(plan_window_q))) begin
        plan_valid_q <= 1'b0;
      end

      if (plan_adv && !plan_skip) pick_valid_q <= !flush_i && !killed(plan_window_q);
      else if (pick_adv || flush_i || (pick_valid_q && killed(pick_window_q))) begin
        pick_valid_q <= 1'b0;
      end

      if (pick_adv) begin
        write_busy_q <= !flush_i && !killed(pick_window_q);
        write_inv_q  <= 1'b1;
        write_idx_q  <= '0;
      end else begin
        write_inv_q <= 1'b0;
        // the index stays on the last line, so the idle line read stays in range
        if (write_grant && !write_last) write_idx_q <= write_idx_q + 1'b1;
        // a kill, fence.i or disable withdraws the remaining lines
        if ((write_grant && write_last) || flush_i || (write_busy_q && killed(
                write_window_q
            ))) begin
          write_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) req_window_q <= window_i;
    if (req_grant) wait_window_q <= req_window_q;
    if (wait_valid_q && tag_rsp_valid_i) begin
      read_window_q <= wait_window_q;
      read_rsp_q    <= tag_rsp_i;
    end
    if (read_adv) begin
      check_window_q <= read_window_q;
      check_ways_q   <= read_rsp_q.valid;
      check_lines_q  <= chk_lines;
      check_clash_q  <= chk_clash;
      check_adj_q    <= chk_adj;
      check_lo_q     <= chk_lo;
      check_hi_q     <= chk_hi;
      check_cum_q    <= chk_cum;
    end
    if (check_adv) begin
      pack_window_q <= check_window_q;
      pack_ways_q   <= check_ways_q;
      pack_keep_q   <= trm_keep & ~trm_inside;
      pack_remove_q <= trm_remove | trm_inside;
      pack_conn_q   <= trm_conn;
      pack_lo_q     <= trm_lo;
      pack_hi_q     <= trm_hi;
      pack_empty_q  <= trm_empty;
      pack_cum_q    <= check_cum_q;
      pack_next_cut_q <= trm_next_cut;
    end
    if (pack_adv) begin
      plan_window_q <= pack_window_q;
      plan_ways_q   <= pack_ways_q;
      plan_keep_q   <= pack_keep_q;
      plan_remove_q <= pack_remove_q;
      plan_conn_q   <= pack_conn_q;
      plan_lines_q  <= pck_lines;
      plan_line_q   <= pck_line;
    end
    if (plan_adv && !plan_skip) begin
      pick_window_q <= plan_window_q;
      pick_ways_q   <= plan_ways_q;
      pick_kept_q   <= pln_kept;
      pick_freed_q  <= plan_remove_q | pln_evict;
      pick_age_q    <= lru_age_i;
      pick_lines_q  <= plan_lines_q;
      pick_line_q   <= plan_line_q;
    end
    if (pick_adv) begin
      write_window_q    <= pick_window_q;
      write_kill_ways_q <= pik_inv;
      write_lines_q     <= pick_lines_q;
      write_line_q      <= pik_line;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `CU_ASSERT_KNOWN(TagReadyKnown, tag_req_ready_i)
  `CU_ASSERT_KNOWN(WriteReadyKnown, wr_ready_i)
  `CU_ASSERT(ResponseAfterGrant, tag_rsp_valid_i == rsp_expect_q)
  `CU_ASSERT(ResponseFindsRoom, !(wait_valid_q && tag_rsp_valid_i) || !read_valid_q || read_adv)
  `CU_ASSERT_STABLE_HS(TagRequestHeld, tag_req_valid_o, tag_req_ready_i, tag_req_o)
  `CU_ASSERT(AtMostThreeLines, !read_valid_q || $countones(chk_lines) <= Lines)
  `CU_ASSERT(ReadLinesDisjoint, !read_valid_q || !chk_overlap)
  `CU_ASSERT(LinesFit, !write_busy_q || write_lines_q != '0)
  `CU_ASSERT(SkipOnlyWhenHeld, !pack_valid_q || !pack_empty_q || !(pack_lo_q < pack_hi_q))
  `CU_ASSERT(KindsOnStarts, !wr_valid_o || (uc_cti_mask(wr_o.tag) & ~wr_o.tag.starts) == '0)
  `CU_COVER(KindsWritten, write_grant && uc_cti_mask(wr_o.tag) != '0)
  `CU_ASSERT(LineUopsFit, !write_busy_q || $countones(write_line.starts) + $countones
             (write_line.cracks) <= UcLineUops)

endmodule
