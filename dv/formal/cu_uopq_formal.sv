// Proof harness of the micro-op queue at a small size

// Inputs are free except for the interface rules below, and cu_uopq_props holds the
// model and the properties. We keep a window of live FTQ entries, from the youngest
// committed block on, so that every pointer the queue compares lies within one
// FTQ span, as it does in the fetch unit.
module cu_uopq_formal
  import cu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        alloc_valid_i,
    input uopq_alloc_t alloc_i,

    input logic                           fast_valid_i,
    input uopq_alloc_t                    fast_i,
    input uop_t        [MaxBlockUops-1:0] fast_uops_i,

    input logic        [DecodeWriteWidth-1:0] wr_valid_i,
    input uopq_write_t [DecodeWriteWidth-1:0] wr_i,

    input squash_t squash_i,
    input logic    deliver_ready_i,

    // the back end commits the oldest uncommitted block
    input logic commit_i
);

  localparam int unsigned EvUopsWidth = $clog2(DeliverWidth + 1);
  localparam int unsigned PosWidth = UopqIdxWidth + 1;
  // first_pc and exit_pc vary only in these bits
  localparam int unsigned PcBits = 4;
  // two tag bits tell any two entries apart
  localparam int unsigned TagWidth = 2;
  // A block larger than the queue never fits. Below 16 entries the queue's room
  // check also truncates larger counts to its pointer width.
  localparam int unsigned MaxCount = (MaxBlockUops < UopqDepth) ? MaxBlockUops : UopqDepth;

  // distance between two FTQ pointers, up to twice the depth
  localparam int unsigned DistWidth = FtqIdxWidth + 1;

  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [DistWidth-1:0] dist_t;

  pos_t                              head;
  pos_t                              tail;
  logic           [   UopqDepth-1:0] filled;
  ftq_ptr_t       [   UopqDepth-1:0] owner;
  ftq_ptr_t                          next_ptr;
  logic           [ EvUopsWidth-1:0] deliver_count;
  ftq_ptr_t                          deliver_last_owner;

  logic                              alloc_ready_o;
  uopq_ptr_t                         alloc_slot_o;
  logic                              fast_ready_o;
  logic                              cont_valid_o;
  cont_redirect_t                    cont_o;
  ftq_ptr_t                          next_ptr_o;
  logic           [DeliverWidth-1:0] deliver_valid_o;
  uop_t           [DeliverWidth-1:0] deliver_uop_o;
  logic           [ EvUopsWidth-1:0] ev_uops_o;
  logic                              ev_idle_o;

  cu_uopq dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_ready_o  (alloc_ready_o),
      .alloc_i        (alloc_i),
      .alloc_slot_o   (alloc_slot_o),
      .fast_valid_i   (fast_valid_i),
      .fast_ready_o   (fast_ready_o),
      .fast_i         (fast_i),
      .fast_uops_i    (fast_uops_i),
      .wr_valid_i     (wr_valid_i),
      .wr_i           (wr_i),
      .squash_i       (squash_i),
      .cont_valid_o   (cont_valid_o),
      .cont_o         (cont_o),
      .next_ptr_o     (next_ptr_o),
      .deliver_valid_o(deliver_valid_o),
      .deliver_uop_o  (deliver_uop_o),
      .deliver_ready_i(deliver_ready_i),
      .ev_uops_o      (ev_uops_o),
      .ev_idle_o      (ev_idle_o)
  );

  cu_uopq_props #(
      .TagWidth(TagWidth)
  ) props (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_ready_o       (alloc_ready_o),
      .alloc_i             (alloc_i),
      .alloc_slot_o        (alloc_slot_o),
      .fast_valid_i        (fast_valid_i),
      .fast_ready_o        (fast_ready_o),
      .fast_i              (fast_i),
      .fast_uops_i         (fast_uops_i),
      .wr_valid_i          (wr_valid_i),
      .wr_i                (wr_i),
      .squash_i            (squash_i),
      .cont_valid_o        (cont_valid_o),
      .cont_o              (cont_o),
      .deliver_valid_o     (deliver_valid_o),
      .deliver_uop_o       (deliver_uop_o),
      .deliver_ready_i     (deliver_ready_i),
      .ev_uops_o           (ev_uops_o),
      .head_o              (head),
      .tail_o              (tail),
      .filled_o            (filled),
      .owner_o             (owner),
      .next_o              (next_ptr),
      .deliver_count_o     (deliver_count),
      .deliver_last_owner_o(deliver_last_owner)
  );

  // Steps from b forward to a. The result is kept narrow, because 32-bit arithmetic
  // slows the solver down.
  function automatic dist_t ftq_dist(ftq_ptr_t a, ftq_ptr_t b);
    logic [DistWidth:0] d;
    d = (DistWidth + 1)'(a.idx) - (DistWidth + 1)'(b.idx);
    if (a.wrap != b.wrap) d = d + (DistWidth + 1)'(FtqDepth);
    if (d[DistWidth]) d = d + (DistWidth + 1)'(2 * FtqDepth);
    return d[DistWidth-1:0];
  endfunction

  function automatic pos_t to_pos(uopq_ptr_t ptr);
    return {ptr.wrap, ptr.idx};
  endfunction

  // ---------------------------------------------------------------------------
  // Live FTQ window
  // ---------------------------------------------------------------------------
  logic     init_q = 1'b1;
  // youngest committed block, the low end of the window
  ftq_ptr_t low_q;
  logic     delivered_valid_q;
  ftq_ptr_t delivered_ptr_q;
  // first block allocated since reset or the last squash with all, while it is
  // still inside the window
  logic     fresh_valid_q;
  ftq_ptr_t fresh_ptr_q;

  pos_t     used;
  dist_t    next_dist;
  logic     commit_fire;

  assign used = tail - head;
  assign next_dist = ftq_dist(next_ptr, low_q);

  // The oldest uncommitted block can commit once it is allocated and delivered, and
  // not while a squash drops it. A block without micro-ops counts as delivered.
  logic head_younger;
  logic commit_dropped;
  assign head_younger = ftq_younger(owner[head[UopqIdxWidth-1:0]], ftq_inc(low_q));
  assign commit_dropped = squash_i.valid && ftq_dist(squash_i.keep_ptr, low_q) == '0;
  assign commit_fire = commit_i && next_dist >= 2 && (used == '0 || head_younger) && !commit_dropped;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q             <= ftq_dec('0);
      delivered_valid_q <= 1'b0;
      delivered_ptr_q   <= '0;
      fresh_valid_q     <= 1'b1;
      fresh_ptr_q       <= '0;
    end else begin
      if (commit_fire) begin
        low_q <= ftq_inc(low_q);
      end
      if (squash_i.valid && squash_i.all) begin
        fresh_valid_q <= 1'b1;
        fresh_ptr_q   <= ftq_inc(squash_i.keep_ptr);
      end else if (commit_fire && ftq_inc(low_q) == fresh_ptr_q) begin
        fresh_valid_q <= 1'b0;
      end
      if (deliver_ready_i && deliver_count != '0) begin
        delivered_valid_q <= 1'b1;
        delivered_ptr_q   <= deliver_last_owner;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interface rules
  // ---------------------------------------------------------------------------
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      // blocks come from the live window, at or after the next one to allocate
      if (alloc_valid_i) begin
        assume (!alloc_i.from_fast);
        assume (int'(alloc_i.ptr.idx) < FtqDepth);
        assume (int'(alloc_i.count) <= MaxCount);
        assume (ftq_dist(alloc_i.ptr, low_q) >= next_dist);
        assume (ftq_dist(alloc_i.ptr, low_q) < FtqDepth);
        assume (alloc_i.first_pc[VaddrWidth-1:PcBits] == '0);
        assume (alloc_i.exit_pc[VaddrWidth-1:PcBits] == '0);
      end
      if (fast_valid_i) begin
        assume (fast_i.from_fast);
        assume (int'(fast_i.ptr.idx) < FtqDepth);
        assume (int'(fast_i.count) <= MaxCount);
        assume (ftq_dist(fast_i.ptr, low_q) >= next_dist);
        assume (ftq_dist(fast_i.ptr, low_q) < FtqDepth);
        assume (fast_i.first_pc[VaddrWidth-1:PcBits] == '0);
        assume (fast_i.exit_pc[VaddrWidth-1:PcBits] == '0);
        for (int k = 0; k < MaxBlockUops; k++) begin
          assume (fast_uops_i[k].ftq == fast_i.ptr);
        end
      end
      // a block belongs to one path
      if (alloc_valid_i && fast_valid_i) begin
        assume (alloc_i.ptr != fast_i.ptr);
      end

      // the decoders fill distinct, allocated, unfilled placeholders
      for (int w = 0; w < DecodeWriteWidth; w++) begin
        if (wr_valid_i[w]) begin
          assume ((to_pos(wr_i[w].slot) - head) < used);
          assume (!filled[wr_i[w].slot.idx]);
          assume (wr_i[w].uop.ftq == owner[wr_i[w].slot.idx]);
          for (int v = w + 1; v < DecodeWriteWidth; v++) begin
            if (wr_valid_i[v]) begin
              assume (wr_i[v].slot.idx != wr_i[w].slot.idx);
            end
          end
        end
      end

      // A back-end squash names an allocated block that is not committed. An
      // internal squash names a live block and never drops a delivered micro-op.
      if (squash_i.valid) begin
        assume (int'(squash_i.keep_ptr.idx) < FtqDepth);
        assume (ftq_dist(squash_i.keep_ptr, low_q) < FtqDepth);
        if (squash_i.all) begin
          assume (ftq_dist(squash_i.keep_ptr, low_q) >= 1);
          assume (ftq_dist(squash_i.keep_ptr, low_q) < next_dist);
        end else begin
          if (delivered_valid_q && ftq_dist(delivered_ptr_q, low_q) < FtqDepth) begin
            assume (!ftq_younger(delivered_ptr_q, squash_i.keep_ptr));
          end
          if (deliver_ready_i && deliver_count != '0) begin
            assume (!ftq_younger(deliver_last_owner, squash_i.keep_ptr));
          end
          // A squash that drops allocated blocks keeps one allocated since the last
          // flush, whose end the queue noted. We compare distances from the low end,
          // because the next block can lie a whole FTQ ahead of it.
          if (fresh_valid_q && next_dist > ftq_dist(ftq_inc(squash_i.keep_ptr), low_q)) begin
            assume (ftq_dist(squash_i.keep_ptr, low_q) >= ftq_dist(fresh_ptr_q, low_q));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability, so that the rules above are not too tight to matter
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      QueueFull : cover (used == pos_t'(UopqDepth));
      DeliverEight : cover (deliver_ready_i && deliver_count == EvUopsWidth'(DeliverWidth));
      PartialSquash :
      cover (squash_i.valid && !squash_i.all && used != '0 && ftq_younger(
          owner[UopqIdxWidth'(tail-1'b1)], squash_i.keep_ptr
      ));
      ContinuityRefused : cover (cont_valid_o);
      HeadWraps : cover (head[UopqIdxWidth] && used != '0);
    end
  end

  // a queue smaller than a block takes a fast block only when it is empty
  if (UopqDepth >= MaxBlockUops) begin : g_fast_after_slow
    always_comb begin
      if (rst_ni) begin
        FastAfterSlow :
        cover (fast_valid_i && fast_ready_o && used != '0 && !filled[head[UopqIdxWidth-1:0]]);
      end
    end
  end else begin : g_fast_into_empty
    always_comb begin
      if (rst_ni) begin
        FastIntoEmpty : cover (fast_valid_i && fast_ready_o);
      end
    end
  end

endmodule
