`include "cu_assert.svh"

// Collects the decoders' micro-ops of cacheable slow-path blocks into windows.
// Each micro-op finds its block record by FTQ pointer, which gives the physical
// window and the I-cache ways. Micro-ops that continue the previous instruction
// in the same window extend the open window; any other start opens a new one,
// and the windows left behind are closed and queued for the writer. The
// micro-ops themselves go into a ring that the writer reads line by line.
module cu_uc_fill_collect
  import cu_pkg::*;
  import cu_uc_pkg::*;
  import cu_uc_fill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    flush_i,
    input squash_t squash_i,

    input logic     pd_fill_valid_i,
    // the block's virtual start and exit are seen again on its micro-ops
    /* verilator lint_off UNUSEDSIGNAL */
    input pd_fill_t pd_fill_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic        [DecodeWriteWidth-1:0] uop_wr_valid_i,
    input uopq_write_t [DecodeWriteWidth-1:0] uop_wr_i,

    input logic [FillKills-1:0]                     kill_valid_i,
    input logic [FillKills-1:0][IcacheSetWidth-1:0] kill_set_i,
    input logic [FillKills-1:0][IcacheWayWidth-1:0] kill_way_i,

    output logic         window_valid_o,
    output fill_window_t window_o,
    input  logic         window_pop_i,

    input  logic      hold_valid_i,
    input  ring_ptr_t hold_ptr_i,
    // the wrap bit only tells a full ring from an empty one
    /* verilator lint_off UNUSEDSIGNAL */
    input  ring_ptr_t read_ptr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output uc_line_t  read_line_o
);

  localparam int unsigned Lanes = DecodeWriteWidth;
  localparam int unsigned LaneCntWidth = $clog2(Lanes + 1);
  localparam int unsigned Windows = FillNewWindows + 1;

  // ---------------------------------------------------------------------------
  // Block records
  // ---------------------------------------------------------------------------
  fill_rec_t [ FillRecords-1:0]                        rec_q;
  logic      [ FillRecords-1:0]                        rec_valid_q;
  logic      [FillRecReach-1:0][WindowUopCntWidth-1:0] rec_used_q;
  fill_rec_t                                           rec_in;

  // Window pair of an incoming block. The second window lies on the next page
  // when the first is the last window of its page.
  always_comb begin
    logic [PageOffsetWidth-UcIndexLow-1:0] page_window;
    page_window = pd_fill_i.paddr[PageOffsetWidth-1:UcIndexLow];
    rec_in.ptr = pd_fill_i.ptr;
    rec_in.w0 = pd_fill_i.paddr[PaddrWidth-1:UcIndexLow];
    rec_in.w1         = (&page_window) ? {pd_fill_i.ppn_next, {(PageOffsetWidth - UcIndexLow) {1'b0}}}
                                       : {pd_fill_i.paddr[PaddrWidth-1:PageOffsetWidth],
                                          page_window + 1'b1};
    rec_in.way_lo = pd_fill_i.way_lo;
    rec_in.way_hi = pd_fill_i.way_hi;
    rec_in.hi_used = pd_fill_i.hi_used;
    rec_in.count = pd_fill_i.count;
    rec_in.cacheable = pd_fill_i.cacheable;
  end

  // Records and micro-ops are taken whole; each use reads only its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rec_killed(fill_rec_t rec, logic [FillKills-1:0] kill_valid,
                                      logic [FillKills-1:0][IcacheSetWidth-1:0] kill_set,
                                      logic [FillKills-1:0][IcacheWayWidth-1:0] kill_way);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < FillKills; k++) begin
      if (kill_valid[k] && ((window_set(
              rec.w0
          ) == kill_set[k] && rec.way_lo == kill_way[k]) || (rec.hi_used && window_set(
              rec.w1
          ) == kill_set[k] && rec.way_hi == kill_way[k]))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A record is taken without looking at the kills of its own cycle, because
  // those come late from the cache's fill arbitration. We check it against
  // them one cycle later, from these registers. Its micro-ops reach the lanes
  // two cycles after the record at the earliest, so none of them sees the
  // record before the check.
  logic [FillKills-1:0]                     kill_valid_q;
  logic [FillKills-1:0][IcacheSetWidth-1:0] kill_set_q;
  logic [FillKills-1:0][IcacheWayWidth-1:0] kill_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_valid_q <= '0;
    end else begin
      kill_valid_q <= kill_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    kill_set_q <= kill_set_i;
    kill_way_q <= kill_way_i;
  end

  // ---------------------------------------------------------------------------
  // Decoder writes, registered
  // ---------------------------------------------------------------------------
  logic       [Lanes-1:0] lane_valid_q;
  fill_lane_t [Lanes-1:0] lane_q;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fill_lane_t to_lane(uop_t uop);
    fill_lane_t lane;
    lane                = '0;
    lane.ptr            = uop.ftq;
    lane.odd            = uop.pc[UcIndexLow];
    lane.fault          = uop.fault;
    lane.kind           = uop.crack_idx ? BrNone : cu_insn_pkg::insn_br_type(uop.insn, 1'b0);
    lane.uop.parcel     = uop.pc[UcIndexLow-1:1];
    lane.uop.rvc        = uop.rvc;
    lane.uop.insn       = uop.insn;
    lane.uop.uclass     = uop.uclass;
    lane.uop.fn         = uop.fn;
    lane.uop.word       = uop.word;
    lane.uop.rd         = uop.rd;
    lane.uop.rs1        = uop.rs1;
    lane.uop.rs2        = uop.rs2;
    lane.uop.rs3        = uop.rs3;
    lane.uop.imm        = uop.imm;
    lane.uop.crack_idx  = uop.crack_idx;
    lane.uop.crack_last = uop.crack_last;
    return lane;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The squash is applied to the writes as they are registered, not to the
  // lanes, because it comes late from recovery and the scan behind the lanes
  // fills the cycle. Lanes registered before the squash are still collected.
  logic [Lanes-1:0] wr_squashed;

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      wr_squashed[i] = squash_i.valid && ftq_younger(uop_wr_i[i].uop.ftq, squash_i.keep_ptr);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= flush_i ? '0 : uop_wr_valid_i & ~wr_squashed;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Lanes; i++) begin
      if (uop_wr_valid_i[i]) lane_q[i] <= to_lane(uop_wr_i[i].uop);
    end
  end

  // ---------------------------------------------------------------------------
  // Ring occupancy
  // ---------------------------------------------------------------------------
  uc_uop_t      [ FillRingDepth-1:0] ring_q;
  ring_ptr_t                         tail_q;
  ring_ptr_t                         tail_d;
  ring_ptr_t                         head;
  logic                              room;

  fill_window_t [FillQueueDepth-1:0] queue_q;
  logic         [FillQueueDepth-1:0] queue_valid_q;
  logic         [FillQueueDepth-1:0] queue_dead_q;
  fill_window_t                      open_q;
  logic                              open_valid_q;
  fill_scan_t                        scan_q;
  logic         [ FillIdleWidth-1:0] idle_q;
  logic                              cut_q;
  logic                              cut_boundary_q;
  logic                              cut_squashed_q;
  logic                              cut_kept;

  // The oldest micro-op still needed belongs to the writer's oldest window,
  // then the queue, then the open window.
  always_comb begin
    head = tail_q;
    if (open_valid_q && !(cut_q && !cut_kept)) head = open_q.ring_start;
    for (int q = FillQueueDepth - 1; q >= 0; q--) begin
      if (queue_valid_q[q] && !queue_dead_q[q]) head = queue_q[q].ring_start;
    end
    if (hold_valid_i) head = hold_ptr_i;
  end

  // A cycle's writes are taken only when all eight fit.
  assign room = (tail_q - head) <= FillRingPtrWidth'(FillRingDepth - Lanes);

  // ---------------------------------------------------------------------------
  // Lanes against their records
  // ---------------------------------------------------------------------------
  logic         [Lanes-1:0]                     lane_ok;
  logic         [Lanes-1:0][  FillRecReach-1:0] lane_hit;
  window_addr_t [Lanes-1:0]                     lane_addr;
  logic         [Lanes-1:0][IcacheWayWidth-1:0] lane_owner;
  logic         [Lanes-1:0][    UcEndWidth-1:0] lane_end;
  logic         [Lanes-1:0]                     lane_next_valid;
  logic         [Lanes-1:0][IcacheWayWidth-1:0] lane_next_way;

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      fill_rec_t rec;
      logic      second;
      logic      straddle;
      rec = '0;
      for (int k = 0; k < FillRecReach; k++) begin
        lane_hit[i][k] = rec_valid_q[k] && rec_q[k].ptr == lane_q[i].ptr;
        if (lane_hit[i][k]) rec = rec_q[k];
      end
      second = lane_q[i].odd != rec.w0[0];
      lane_addr[i] = second ? rec.w1 : rec.w0;
      lane_owner[i] = second ? rec.way_hi : rec.way_lo;
      lane_end[i] = {1'b0, lane_q[i].uop.parcel} + (lane_q[i].uop.rvc ? 5'd1 : 5'd2);
      straddle = lane_end[i] > UcEndWidth'(UcWindowParcels);
      lane_next_valid[i] = straddle && lane_addr[i][0];
      lane_next_way[i] = rec.way_hi;
      // Only the first window's last instruction can straddle, and into the
      // next line only with the second half-line read. A flush is left to the
      // window and queue updates, which drop whatever these lanes build.
      lane_ok[i] = lane_valid_q[i] && (|lane_hit[i]) && rec.cacheable &&
          lane_q[i].fault == FaultNone && room &&
          !(straddle && (second || (lane_addr[i][0] && !rec.hi_used)));
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Continuation scan
  // ---------------------------------------------------------------------------
  logic       [             Lanes-1:0]                         lane_live;
  logic       [             Lanes-1:0]                         lane_start;
  logic       [             Lanes-1:0][FillWindowSelWidth-1:0] lane_window;
  logic       [             Lanes-1:0]                         lane_any;
  fill_scan_t                                                  scan_end;
  logic       [FillWindowSelWidth-1:0]                         started;

  always_comb begin
    fill_scan_t scan;
    scan = scan_q;
    scan.live = scan_q.live && open_valid_q;
    scan.window = '0;
    started = '0;
    for (int i = 0; i < Lanes; i++) begin
      logic cont;
      lane_live[i]   = 1'b0;
      lane_start[i]  = 1'b0;
      lane_window[i] = scan.window;
      if (lane_q[i].uop.crack_idx) begin
        cont = scan.live && scan.half && lane_ok[i] && lane_q[i].uop.parcel == scan.parcel &&
            lane_addr[i] == scan.addr;
      end else begin
        cont = scan.live && !scan.half && lane_ok[i] && lane_addr[i] == scan.addr &&
            lane_owner[i] == scan.owner_way && {1'b0, lane_q[i].uop.parcel} == scan.end_parcel;
      end
      if (lane_valid_q[i]) begin
        lane_start[i] = lane_ok[i] && !cont && !lane_q[i].uop.crack_idx &&
            started < FillWindowSelWidth'(FillNewWindows);
        lane_live[i] = cont || lane_start[i];
        if (lane_start[i]) begin
          started = started + 1'b1;
          lane_window[i] = started;
        end
        scan.live = lane_live[i];
        scan.half = lane_live[i] && !lane_q[i].uop.crack_last;
        scan.ptr = lane_q[i].ptr;
        scan.addr = lane_addr[i];
        scan.owner_way = lane_owner[i];
        scan.parcel = lane_q[i].uop.parcel;
        scan.end_parcel = lane_end[i];
        scan.window = lane_window[i];
      end
    end
    scan_end = scan;
  end

  assign lane_any = lane_valid_q;

  // Lanes refused for room take their blocks out of the cache. A window that
  // the first of them would have continued inside a block is cut short and
  // dropped. It is never read, as a block needs its whole range, but its lines
  // would still evict others.
  logic     [Lanes-1:0] lane_refused;
  logic                 cut_short;
  ftq_ptr_t             cut_ptr;

  always_comb begin
    logic first;
    first = 1'b1;
    cut_short = 1'b0;
    cut_ptr = lane_q[0].ptr;
    for (int i = 0; i < Lanes; i++) begin
      lane_refused[i] = 1'b0;
      for (int k = 0; k < FillRecReach; k++) begin
        if (lane_hit[i][k] && rec_q[k].cacheable) lane_refused[i] = 1'b1;
      end
      lane_refused[i] = lane_refused[i] && lane_valid_q[i] && !room && !flush_i &&
          lane_q[i].fault == FaultNone;
      if (lane_valid_q[i] && first) begin
        first   = 1'b0;
        cut_ptr = lane_q[i].ptr;
        if (lane_q[i].uop.crack_idx) begin
          cut_short = scan_q.half && lane_q[i].uop.parcel == scan_q.parcel;
        end else begin
          cut_short = !scan_q.half && lane_owner[i] == scan_q.owner_way &&
              {1'b0, lane_q[i].uop.parcel} == scan_q.end_parcel;
        end
        cut_short = cut_short && lane_refused[i] && open_valid_q && scan_q.live &&
            lane_addr[i] == scan_q.addr;
      end
    end
  end

  // A cut at a block boundary keeps the window, which then holds whole
  // blocks. The refused lane starts a block when the window's last micro-op
  // belongs to another one, and a block that this cycle's squash names never
  // sends the rest of its micro-ops. The squash arrives too late for the scan,
  // so every cut window is held for one more cycle and closed or dropped from
  // registers. A window dropped there no longer counts against the ring's room
  // in that cycle.
  logic open_killed;
  logic cut_hold;

  assign open_killed = window_killed(open_q, kill_valid_i, kill_set_i, kill_way_i);
  assign cut_hold = cut_short && !open_killed;
  assign cut_kept = cut_boundary_q || cut_squashed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q          <= 1'b0;
      cut_boundary_q <= 1'b0;
      cut_squashed_q <= 1'b0;
    end else begin
      cut_q          <= cut_hold;
      cut_boundary_q <= cut_ptr != scan_q.ptr;
      cut_squashed_q <= squash_i.valid && ftq_younger(cut_ptr, squash_i.keep_ptr);
    end
  end

  // Ring positions of the live lanes
  logic [Lanes-1:0][FillRingPtrWidth-1:0] lane_pos;

  always_comb begin
    ring_ptr_t pos;
    pos = tail_q;
    for (int i = 0; i < Lanes; i++) begin
      lane_pos[i] = pos;
      if (lane_live[i]) pos = pos + 1'b1;
    end
    tail_d = pos;
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Lanes; i++) begin
      if (lane_live[i]) ring_q[lane_pos[i][FillRingIdxWidth-1:0]] <= lane_q[i].uop;
    end
  end

  // ---------------------------------------------------------------------------
  // Window descriptors of this cycle: the open one and the new ones
  // ---------------------------------------------------------------------------
  fill_window_t [Windows-1:0] window;
  logic         [Windows-1:0] window_exists;

  always_comb begin
    for (int w = 0; w < Windows; w++) begin
      window[w] = (w == 0) ? open_q : '0;
      window_exists[w] = (w == 0) ? open_valid_q : (started >= FillWindowSelWidth'(w));
      for (int i = 0; i < Lanes; i++) begin
        if (lane_live[i] && lane_window[i] == FillWindowSelWidth'(w)) begin
          if (lane_start[i]) begin
            window[w].addr       = lane_addr[i];
            window[w].owner_way  = lane_owner[i];
            window[w].first      = lane_q[i].uop.parcel;
            window[w].ring_start = lane_pos[i];
          end
          if (lane_q[i].uop.crack_last) begin
            window[w].starts[lane_q[i].uop.parcel] = 1'b1;
            window[w].cracks[lane_q[i].uop.parcel] = lane_q[i].uop.crack_idx;
            window[w].kinds[lane_q[i].uop.parcel] = lane_q[i].kind;
            window[w].count = window[w].count + (lane_q[i].uop.crack_idx ? 5'd2 : 5'd1);
            window[w].last_end = lane_end[i];
            window[w].next_valid = lane_next_valid[i];
            window[w].next_way = lane_next_way[i];
          end
        end
      end
    end
  end

  // The window of the last live lane stays open unless it is complete or has
  // sat idle; every other window touched this cycle closes.
  logic                          stay_open;
  logic [FillWindowSelWidth-1:0] stay_window;
  logic                          complete;
  logic                          idle_out;
  logic [           Windows-1:0] window_close;

  always_comb begin
    stay_window = scan_end.window;
    complete = !scan_end.half && scan_end.end_parcel >= UcEndWidth'(UcWindowParcels);
    idle_out = !(|lane_any) && idle_q >= FillIdleWidth'(FillIdleClose - 1);
    stay_open = scan_end.live && !complete && !idle_out && !flush_i &&
        !window_killed(window[stay_window], kill_valid_i, kill_set_i, kill_way_i);
    for (int w = 0; w < Windows; w++) begin
      window_close[w] = window_exists[w] && !(stay_open && stay_window == FillWindowSelWidth'(w))
          && !(cut_short && w == 0) && !(cut_q && !cut_kept && w == 0) &&
          window[w].count != '0 && !flush_i &&
          !window_killed(window[w], kill_valid_i, kill_set_i, kill_way_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Closed-window queue
  // ---------------------------------------------------------------------------
  fill_window_t [FillQueueDepth-1:0] queue_d;
  logic         [FillQueueDepth-1:0] queue_valid_d;
  logic         [FillQueueDepth-1:0] queue_dead_d;
  logic                              queue_pop;

  assign window_valid_o = queue_valid_q[0] && !queue_dead_q[0];
  assign window_o = queue_q[0];
  assign queue_pop = queue_valid_q[0] && (queue_dead_q[0] || window_pop_i);

  always_comb begin
    int unsigned n;
    queue_d = queue_q;
    queue_valid_d = queue_valid_q;
    queue_dead_d = queue_dead_q;
    for (int q = 0; q < FillQueueDepth; q++) begin
      if (window_killed(queue_q[q], kill_valid_i, kill_set_i, kill_way_i)) queue_dead_d[q] = 1'b1;
    end
    if (queue_pop) begin
      for (int q = 0; q < FillQueueDepth - 1; q++) begin
        queue_d[q] = queue_d[q+1];
        queue_valid_d[q] = queue_valid_d[q+1];
        queue_dead_d[q] = queue_dead_d[q+1];
      end
      queue_valid_d[FillQueueDepth-1] = 1'b0;
      queue_dead_d[FillQueueDepth-1]  = 1'b0;
    end
    n = 0;
    for (int q = 0; q < FillQueueDepth; q++) begin
      if (queue_valid_d[q]) n = q + 1;
    end
    // A window that finds the queue full is dropped.
    for (int w = 0; w < Windows; w++) begin
      if (window_close[w] && n < FillQueueDepth) begin
        queue_d[n] = window[w];
        queue_valid_d[n] = 1'b1;
        queue_dead_d[n] = 1'b0;
        n++;
      end
    end
    if (flush_i) queue_valid_d = '0;
  end

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  fill_rec_t [ FillRecords-1:0]                        rec_d;
  logic      [ FillRecords-1:0]                        rec_valid_d;
  logic      [FillRecReach-1:0][WindowUopCntWidth-1:0] rec_used_d;

  always_comb begin
    logic        [FillRecReach-1:0]                        done;
    logic        [FillRecReach-1:0][WindowUopCntWidth-1:0] used;
    int unsigned                                           pops;
    int unsigned                                           n;
    rec_d = rec_q;
    rec_valid_d = rec_valid_q;

    // A record is done when all its micro-ops went by, or when a younger
    // block's micro-op did.
    for (int k = 0; k < FillRecReach; k++) begin
      logic [LaneCntWidth-1:0] matched;
      logic                    younger;
      matched = '0;
      younger = 1'b0;
      for (int i = 0; i < Lanes; i++) begin
        if (lane_valid_q[i]) begin
          matched = matched + LaneCntWidth'(lane_hit[i][k]);
          younger = younger || ftq_younger(lane_q[i].ptr, rec_q[k].ptr);
        end
      end
      used[k] = rec_used_q[k] + WindowUopCntWidth'(matched);
      done[k] = rec_valid_q[k] && (used[k] >= WindowUopCntWidth'(rec_q[k].count) || younger);
    end
    pops = 0;
    for (int k = 0; k < FillRecReach; k++) begin
      if (done[k] && pops == k) pops = k + 1;
    end

    for (int k = 0; k < FillRecords; k++) begin
      logic killed_now;
      logic killed_last;
      killed_now  = rec_killed(rec_q[k], kill_valid_i, kill_set_i, kill_way_i);
      killed_last = rec_killed(rec_q[k], kill_valid_q, kill_set_q, kill_way_q);
      if (killed_now || killed_last) rec_d[k].cacheable = 1'b0;
    end
    for (int k = 0; k < FillRecReach; k++) begin
      for (int i = 0; i < Lanes; i++) begin
        if (lane_refused[i] && lane_hit[i][k]) rec_d[k].cacheable = 1'b0;
      end
    end
    for (int k = 0; k < FillRecords; k++) begin
      if (k + pops < FillRecords) begin
        rec_d[k] = rec_d[k+pops];
        rec_valid_d[k] = rec_valid_q[k+pops];
      end else begin
        rec_valid_d[k] = 1'b0;
      end
    end
    for (int k = 0; k < FillRecReach; k++) begin
      rec_used_d[k] = (k + pops < FillRecReach) ? used[k+pops] : '0;
    end

    // Records of squashed blocks leave; they are the youngest, so the rest
    // stays in order. A back-end redirect empties the decoders, so no record
    // gets another micro-op and all of them leave.
    if (squash_i.valid) begin
      for (int k = 0; k < FillRecords; k++) begin
        if (squash_i.all || ftq_younger(rec_d[k].ptr, squash_i.keep_ptr)) rec_valid_d[k] = 1'b0;
      end
    end

    n = 0;
    for (int k = 0; k < FillRecords; k++) begin
      if (rec_valid_d[k]) n = k + 1;
    end
    // Blocks that own no micro-op, or can never be cached, need no record.
    if (pd_fill_valid_i && pd_fill_i.cacheable && pd_fill_i.count != '0 && n < FillRecords &&
        !flush_i) begin
      rec_d[n] = rec_in;
      rec_valid_d[n] = 1'b1;
      if (n < FillRecReach) rec_used_d[n] = '0;
    end
    if (flush_i) rec_valid_d = '0;
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  fill_scan_t scan_d;
  logic       open_valid_d;

  always_comb begin
    scan_d = scan_end;
    scan_d.live = stay_open;
    open_valid_d = stay_open || cut_hold;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q   <= '0;
      rec_used_q    <= '0;
      queue_valid_q <= '0;
      queue_dead_q  <= '0;
      open_valid_q  <= 1'b0;
      scan_q        <= '0;
      idle_q        <= '0;
      tail_q        <= '0;
    end else begin
      rec_valid_q <= rec_valid_d;
      rec_used_q <= rec_used_d;
      queue_valid_q <= queue_valid_d;
      queue_dead_q <= queue_dead_d;
      open_valid_q <= open_valid_d;
      scan_q <= scan_d;
      idle_q        <= (|lane_any || !stay_open) ? '0
                       : (idle_q == FillIdleWidth'(FillIdleClose)) ? idle_q : idle_q + 1'b1;
      tail_q <= tail_d;
    end
  end

  always_ff @(posedge clk_i) begin
    rec_q   <= rec_d;
    queue_q <= queue_d;
    open_q  <= window[stay_window];
  end

  // Ring read for the writer
  always_comb begin
    for (int j = 0; j < UcLineUops; j++) begin
      read_line_o[j] = ring_q[FillRingIdxWidth'(read_ptr_i[FillRingIdxWidth-1:0]+j)];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [UcWindowParcels-1:0] queued_kinds;

  always_comb begin
    for (int p = 0; p < UcWindowParcels; p++) begin
      queued_kinds[p] = window_o.kinds[p] != BrTypeWidth'(BrNone);
    end
  end

  `CU_ASSERT_KNOWN(LaneValidKnown, lane_valid_q)
  `CU_ASSERT_KNOWN(FillValidKnown, pd_fill_valid_i)
  `CU_ASSERT(RingNeverOverflows, (tail_q - head) <= FillRingPtrWidth'(FillRingDepth))
  `CU_ASSERT(OpenWindowFits, !open_valid_q || open_q.count <= WindowUopCntWidth'(MaxBlockUops))
  `CU_ASSERT(
      QueuedWindowsFit,
      !window_valid_o || (window_o.count != '0 && window_o.count <= WindowUopCntWidth'(MaxBlockUops)))
  `CU_ASSERT(CutWindowHeld, cut_short |-> !window_close[0] && !stay_open && stay_window == '0)
  `CU_ASSERT(CutWindowDropped,
             cut_q && !cut_kept |-> !window_close[0] && !(stay_open && stay_window == '0))
  `CU_ASSERT(
      CutWindowKept,
      cut_q && cut_kept && open_q.count != '0 && !flush_i && !open_killed |-> window_close[0])
  `CU_COVER(RefusedBoundaryKeepsWindow, cut_q && cut_boundary_q && window_close[0])
  `CU_COVER(RefusedSquashKeepsWindow, cut_q && cut_squashed_q && !cut_boundary_q && window_close[0])
  `CU_ASSERT(QueuedKindsOnStarts, !window_valid_o || (queued_kinds & ~window_o.starts) == '0)
  `CU_ASSERT(QueueInOrder, !queue_valid_q[1] || queue_valid_q[0])
  `CU_ASSERT(RecordsInOrder, !rec_valid_q[1] || rec_valid_q[0])

  // the kill check of a new record lands before its first micro-op
  logic                 offered_q;
  ftq_ptr_t             offered_ptr_q;
  logic     [Lanes-1:0] lane_on_offered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= pd_fill_valid_i && pd_fill_i.cacheable && (pd_fill_i.count != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    offered_ptr_q <= pd_fill_i.ptr;
  end

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      lane_on_offered[i] = lane_valid_q[i] && (lane_q[i].ptr == offered_ptr_q);
    end
  end

  // no block refused for room goes on in the next cycle
  logic     [Lanes-1:0] refused_q;
  ftq_ptr_t [Lanes-1:0] refused_ptr_q;
  logic     [Lanes-1:0] lane_after_refusal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else begin
      refused_q <= lane_refused;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Lanes; i++) begin
      refused_ptr_q[i] <= lane_q[i].ptr;
    end
  end

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      lane_after_refusal[i] = 1'b0;
      for (int j = 0; j < Lanes; j++) begin
        if (lane_live[i] && refused_q[j] && refused_ptr_q[j] == lane_q[i].ptr) begin
          lane_after_refusal[i] = 1'b1;
        end
      end
    end
  end

  `CU_ASSERT(RefusedBlockStaysOut, !(|lane_after_refusal))
  `CU_ASSERT(MicroOpsAfterRecordCheck, offered_q |-> !(|lane_on_offered))
  `CU_ASSERT(NothingAfterFlush, flush_i |=> !window_valid_o && !open_valid_q)

endmodule
