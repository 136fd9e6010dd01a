`include "cu_assert.svh"

// Fetch-directed prefetcher. A pointer walks the FTQ from the steer pointer
// towards the tail, one block a cycle once the block's final range is known,
// and turns each block into the one or two physical lines it touches. Lines
// that are not already queued or recently probed enter a 16-entry queue, whose
// head is probed through the cache's probe port every cycle and either dropped
// or sent as a prefetch read.
module cu_prefetch
  import cu_pkg::*;
#(
    parameter int unsigned QueueDepth  = PfQueueDepth,
    parameter int unsigned RecentLines = PfRecentLines
) (
    input logic clk_i,
    input logic rst_ni,

    input logic enable_i,

    // FTQ read port
    output logic     [    FtqIdxWidth-1:0] ftq_idx_o,
    input  logic     [PageOffsetWidth-1:0] ftq_offset_i,
    input  logic     [  BlockLenWidth-1:0] ftq_len_i,
    input  trans_t                         ftq_trans_i,
    input  logic                           ftq_final_seen_i,
    input  ftq_ptr_t                       steer_ptr_i,
    input  ftq_ptr_t                       tail_ptr_i,
    input  squash_t                        squash_i,

    // invalidation handshake and fence.i of the cache
    input logic                     inval_fire_i,
    input logic [LineAddrWidth-1:0] inval_line_i,
    input logic                     fencei_i,

    // probe port of the cache
    output logic                     probe_valid_o,
    input  logic                     probe_ready_i,
    output logic [LineAddrWidth-1:0] probe_line_o,
    input  logic                     probe_issue_i,

    output logic       ev_request_o,
    output logic [1:0] ev_drop_o
);

  localparam int unsigned QueueIdxWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned RecentIdxWidth = $clog2(RecentLines);
  localparam int unsigned LinesPerBlock = 2;
  localparam int unsigned LineIdxWidth = PageOffsetWidth - LineOffsetWidth;
  // block end plus one parcel of a straddling instruction, in bytes from the line start
  localparam int unsigned ReachWidth = LineOffsetWidth + 1;

  typedef logic [LineAddrWidth-1:0] line_t;

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  ftq_ptr_t ptr_q;
  ftq_ptr_t ptr_d;
  logic     resync_q;
  ftq_ptr_t read_ptr;
  logic     walk_valid;
  logic     walk_fire;
  logic     cand_advance;

  // The pointer never trails steer, and after a squash it restarts there.
  assign read_ptr   = (resync_q || ftq_younger(steer_ptr_i, ptr_q)) ? steer_ptr_i : ptr_q;
  assign ftq_idx_o  = read_ptr.idx;

  // The walk waits for the block's P3 record, since the micro-BTB's guess of
  // the end can be short and would leave out the second line. The FTQ's read
  // already counts a record that arrives in this cycle, length included.
  assign walk_valid = enable_i && !squash_i.valid && (read_ptr != tail_ptr_i) && ftq_final_seen_i;
  assign walk_fire  = walk_valid && cand_advance;

  always_comb begin
    ptr_d = read_ptr;
    if (walk_fire) ptr_d = ftq_inc(read_ptr);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q    <= '0;
      resync_q <= 1'b1;
    end else begin
      ptr_q    <= ptr_d;
      resync_q <= squash_i.valid || !enable_i;
    end
  end

  // Lines of the block
  logic  [LinesPerBlock-1:0] block_line_ok;
  line_t [LinesPerBlock-1:0] block_line;
  logic  [   ReachWidth-1:0] reach;
  logic                      next_in_page;

  always_comb begin
    reach = ReachWidth'(ftq_offset_i[LineOffsetWidth-1:0]) + ReachWidth'({ftq_len_i, 1'b0}) +
        ReachWidth'(ParcelBytes);
    next_in_page = ~&ftq_offset_i[PageOffsetWidth-1:LineOffsetWidth];

    block_line[0] = {ftq_trans_i.ppn0, ftq_offset_i[PageOffsetWidth-1:LineOffsetWidth]};
    block_line_ok[0] = (ftq_trans_i.fault0 == FaultNone) && !ftq_trans_i.pmp_deny0;

    // the next line is on the second page when the start line ends the page
    if (next_in_page) begin
      block_line[1] = {
        ftq_trans_i.ppn0, ftq_offset_i[PageOffsetWidth-1:LineOffsetWidth] + LineIdxWidth'(1)
      };
      block_line_ok[1] = (ftq_trans_i.fault0 == FaultNone);
    end else begin
      block_line[1] = {ftq_trans_i.ppn1, LineIdxWidth'(0)};
      block_line_ok[1] = ftq_trans_i.crosses && (ftq_trans_i.fault1 == FaultNone);
    end
    block_line_ok[1] = block_line_ok[1] && !ftq_trans_i.pmp_deny1 &&
        (reach > ReachWidth'(LineBytes));
  end

  // ---------------------------------------------------------------------------
  // Candidate stage and filter
  // ---------------------------------------------------------------------------
  logic  [  LinesPerBlock-1:0] cand_valid_q;
  line_t [  LinesPerBlock-1:0] cand_line_q;
  logic  [  LinesPerBlock-1:0] cand_known;
  logic  [  LinesPerBlock-1:0] cand_enq;

  logic  [     QueueDepth-1:0] queue_valid_q;
  line_t [     QueueDepth-1:0] queue_line_q;
  logic  [  QueueIdxWidth-1:0] head_q;
  logic  [  QueueIdxWidth-1:0] tail_q;
  logic  [QueueCountWidth-1:0] count_q;
  logic                        queue_room;

  logic  [    RecentLines-1:0] recent_valid_q;
  line_t [    RecentLines-1:0] recent_line_q;
  logic  [ RecentIdxWidth-1:0] recent_next_q;

  // Room for a whole block is asked for, so a block is never split.
  assign queue_room   = count_q <= QueueCountWidth'(QueueDepth - LinesPerBlock);
  assign cand_advance = !(|cand_valid_q) || queue_room;

  always_comb begin
    for (int c = 0; c < LinesPerBlock; c++) begin
      cand_known[c] = 1'b0;
      for (int q = 0; q < QueueDepth; q++) begin
        if (queue_valid_q[q] && (queue_line_q[q] == cand_line_q[c])) cand_known[c] = 1'b1;
      end
      for (int r = 0; r < RecentLines; r++) begin
        if (recent_valid_q[r] && (recent_line_q[r] == cand_line_q[c])) cand_known[c] = 1'b1;
      end
      cand_enq[c] = cand_valid_q[c] && !cand_known[c] && queue_room && !squash_i.valid && enable_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
    end else if (squash_i.valid || !enable_i) begin
      cand_valid_q <= '0;
    end else if (cand_advance) begin
      cand_valid_q <= walk_fire ? block_line_ok : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_fire && cand_advance) begin
      cand_line_q <= block_line;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  logic                     probe_fire;
  logic [QueueIdxWidth-1:0] enq_idx    [LinesPerBlock];
  logic [QueueIdxWidth-1:0] enq_count;
  logic                     flush;

  assign flush = squash_i.valid || !enable_i;
  assign probe_valid_o = queue_valid_q[head_q] && enable_i;
  assign probe_line_o = queue_line_q[head_q];
  assign probe_fire = probe_valid_o && probe_ready_i;

  // the second line takes the slot after the first when both go in
  always_comb begin
    enq_idx[0] = tail_q;
    enq_idx[1] = tail_q + QueueIdxWidth'(cand_enq[0]);
    enq_count  = QueueIdxWidth'(cand_enq[0]) + QueueIdxWidth'(cand_enq[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
    end else if (flush) begin
      queue_valid_q <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
    end else begin
      if (probe_fire) begin
        queue_valid_q[head_q] <= 1'b0;
        head_q                <= head_q + 1'b1;
      end
      for (int c = 0; c < LinesPerBlock; c++) begin
        if (cand_enq[c]) queue_valid_q[enq_idx[c]] <= 1'b1;
      end
      tail_q  <= tail_q + enq_count;
      count_q <= count_q + QueueCountWidth'(enq_count) - QueueCountWidth'(probe_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < LinesPerBlock; c++) begin
      if (cand_enq[c]) queue_line_q[enq_idx[c]] <= cand_line_q[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Recent-line filter
  // ---------------------------------------------------------------------------
  // Every probed line is remembered for a while, so the lines of a loop are
  // not probed again on every pass. A line that fence.i or an invalidation
  // removes from the cache is forgotten at once, so that it is fetched again.
  logic [RecentLines-1:0] recent_inval;

  always_comb begin
    for (int r = 0; r < RecentLines; r++) begin
      recent_inval[r] = inval_fire_i && (recent_line_q[r] == inval_line_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
      recent_next_q  <= '0;
    end else if ((squash_i.valid && squash_i.all) || !enable_i || fencei_i) begin
      recent_valid_q <= '0;
      recent_next_q  <= '0;
    end else begin
      recent_valid_q <= (recent_valid_q | (RecentLines'(probe_fire) << recent_next_q)) &
          ~recent_inval;
      if (probe_fire) recent_next_q <= recent_next_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_fire) begin
      recent_line_q[recent_next_q] <= probe_line_o;
    end
  end

  // every squash clears the queue, whichever entry it keeps
  logic unused_squash;
  assign unused_squash = ^squash_i.keep_ptr;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic [1:0] drop_count;

  always_comb begin
    drop_count = 2'(probe_fire && !probe_issue_i);
    for (int c = 0; c < LinesPerBlock; c++) begin
      drop_count = drop_count + 2'(cand_valid_q[c] && cand_known[c] && queue_room && !flush);
    end
  end

  assign ev_request_o = probe_issue_i;
  assign ev_drop_o    = drop_count;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [QueueCountWidth-1:0] valid_count;

  always_comb begin
    valid_count = '0;
    for (int q = 0; q < QueueDepth; q++)
    valid_count = valid_count + QueueCountWidth'(queue_valid_q[q]);
  end

  `CU_ASSERT(QueueNoOverflow, count_q <= QueueCountWidth'(QueueDepth))
  `CU_ASSERT(QueueCountMatches, valid_count == count_q)
  `CU_ASSERT(EnqueueFirstFree, cand_enq[0] |-> !queue_valid_q[enq_idx[0]])
  `CU_ASSERT(EnqueueSecondFree, cand_enq[1] |-> !queue_valid_q[enq_idx[1]])
  `CU_ASSERT(IssueNeedsProbe, probe_issue_i |-> probe_fire)
  `CU_ASSERT(CandidatesDiffer, (&cand_valid_q) |-> (cand_line_q[0] != cand_line_q[1]))
  `CU_ASSERT(ProbeStable, (probe_valid_o && !probe_ready_i && !flush) |=> $stable(probe_line_o))
  `CU_ASSERT_KNOWN(ProbeValidKnown, probe_valid_o)
  `CU_ASSERT(ProbeLineKnown, probe_valid_o |-> !$isunknown(probe_line_o))
  `CU_COVER(QueueFull, count_q == QueueCountWidth'(QueueDepth))
  `CU_COVER(PointerJumps, !resync_q && ftq_younger(steer_ptr_i, ptr_q))
  `CU_COVER(TwoLinesQueued, &cand_enq)

endmodule
