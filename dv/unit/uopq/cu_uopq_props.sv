// Order, squash and progress properties of the micro-op queue

// We keep a model of the queue built from the specification alone: the head and
// tail as positions, per position a filled bit, a fault bit, the owning FTQ entry
// and a tag of the micro-op written there, and per FTQ entry the tail after its
// block, to which a squash that keeps the block returns. Delivery must show exactly the
// filled run from the head, each lane with the tag written at its position, so a
// lost, repeated, reordered or squashed micro-op fails. The SymbiYosys harness
// runs the same properties as immediate assertions under FORMAL.
module cu_uopq_props
  import cu_pkg::*;
#(
    // low bits of imm compared as the tag, enough to tell any two entries apart
    parameter int unsigned TagWidth = 32,
    localparam int unsigned EvUopsWidth = $clog2(DeliverWidth + 1),
    localparam int unsigned PosWidth = UopqIdxWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        alloc_valid_i,
    input logic        alloc_ready_o,
    input uopq_alloc_t alloc_i,
    input uopq_ptr_t   alloc_slot_o,

    input logic                           fast_valid_i,
    input logic                           fast_ready_o,
    input uopq_alloc_t                    fast_i,
    input uop_t        [MaxBlockUops-1:0] fast_uops_i,

    input logic        [DecodeWriteWidth-1:0] wr_valid_i,
    input uopq_write_t [DecodeWriteWidth-1:0] wr_i,

    input squash_t squash_i,

    input logic           cont_valid_o,
    input cont_redirect_t cont_o,

    input logic [DeliverWidth-1:0] deliver_valid_o,
    input uop_t [DeliverWidth-1:0] deliver_uop_o,
    input logic                    deliver_ready_i,

    input logic [EvUopsWidth-1:0] ev_uops_o,

    // model state for the proof's interface rules
    output logic     [   PosWidth-1:0] head_o,
    output logic     [   PosWidth-1:0] tail_o,
    output logic     [  UopqDepth-1:0] filled_o,
    output ftq_ptr_t [  UopqDepth-1:0] owner_o,
    output ftq_ptr_t                   next_o,
    output logic     [EvUopsWidth-1:0] deliver_count_o,
    output ftq_ptr_t                   deliver_last_owner_o
);

  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [TagWidth-1:0] tag_t;

  function automatic pos_t to_pos(uopq_ptr_t ptr);
    return {ptr.wrap, ptr.idx};
  endfunction

  function automatic logic [UopqIdxWidth-1:0] index(pos_t position);
    return position[UopqIdxWidth-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  pos_t                      head_q;
  pos_t                      tail_q;
  logic     [ UopqDepth-1:0] filled_q;
  logic     [ UopqDepth-1:0] fault_q;
  ftq_ptr_t [ UopqDepth-1:0] owner_q;
  tag_t     [ UopqDepth-1:0] tag_q;
  logic                      stop_q;
  ftq_ptr_t                  next_q;
  logic                      prev_ft_q;
  logic     [VaddrWidth-1:0] prev_exit_q;
  logic                      last_valid_q;
  ftq_ptr_t                  last_ptr_q;

  pos_t                      used;
  assign used = tail_q - head_q;

  // ---------------------------------------------------------------------------
  // Expected delivery
  // ---------------------------------------------------------------------------
  logic     [DeliverWidth-1:0] expect_valid;
  pos_t     [DeliverWidth-1:0] lane_pos;
  tag_t     [DeliverWidth-1:0] lane_tag;
  ftq_ptr_t [DeliverWidth-1:0] lane_owner;
  logic     [ EvUopsWidth-1:0] expect_count;
  logic                        expect_fault;
  ftq_ptr_t                    expect_last_owner;

  always_comb begin
    logic open;
    open = !stop_q;
    expect_count = '0;
    expect_fault = 1'b0;
    expect_last_owner = '0;
    for (int n = 0; n < DeliverWidth; n++) begin
      lane_pos[n] = head_q + pos_t'(n);
      lane_tag[n] = tag_q[index(lane_pos[n])];
      lane_owner[n] = owner_q[index(lane_pos[n])];
      expect_valid[n] = open && (pos_t'(n) < used) && filled_q[index(lane_pos[n])];
      open = expect_valid[n] && !fault_q[index(lane_pos[n])];
      if (expect_valid[n]) begin
        expect_count = EvUopsWidth'(n + 1);
        expect_fault = expect_fault || fault_q[index(lane_pos[n])];
        expect_last_owner = owner_q[index(lane_pos[n])];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected allocation
  // ---------------------------------------------------------------------------
  logic        slow_next;
  logic        fast_next;
  uopq_alloc_t offer;
  logic        mismatch;
  logic        room;
  logic        block_room;
  logic        slow_dropped;
  logic        fast_dropped;
  logic        alloc_fire;

  assign slow_next = alloc_valid_i && (alloc_i.ptr == next_q);
  assign fast_next = fast_valid_i && (fast_i.ptr == next_q);
  assign offer = fast_next ? fast_i : alloc_i;
  assign mismatch = prev_ft_q && (offer.first_pc != prev_exit_q);
  assign room = ({1'b0, used} + (PosWidth + 1)'(offer.count)) <= (PosWidth + 1)'(UopqDepth);
  // a block also waits for room for the largest block, or for a whole queue that
  // is smaller than one
  assign block_room = room && (({1'b0, used} + (PosWidth + 1)'(
      (MaxBlockUops < UopqDepth) ? MaxBlockUops : UopqDepth)) <= (PosWidth + 1)'(UopqDepth));
  assign slow_dropped = squash_i.valid && (squash_i.all || ftq_younger(
      alloc_i.ptr, squash_i.keep_ptr
  ));
  assign fast_dropped = squash_i.valid && (squash_i.all || ftq_younger(
      fast_i.ptr, squash_i.keep_ptr
  ));
  assign alloc_fire = (slow_next && !slow_dropped || fast_next && !fast_dropped) && block_room &&
      !mismatch;

  // ---------------------------------------------------------------------------
  // Squash: the tail goes back to the end of the kept block, noted at allocation
  // ---------------------------------------------------------------------------
  pos_t [FtqDepth-1:0] end_q;
  logic                drops_entries;
  assign drops_entries = squash_i.valid && !squash_i.all && last_valid_q && ftq_younger(
      last_ptr_q, squash_i.keep_ptr
  );

  // ---------------------------------------------------------------------------
  // Model update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      filled_q     <= '0;
      fault_q      <= '0;
      owner_q      <= '0;
      tag_q        <= '0;
      end_q        <= '0;
      stop_q       <= 1'b0;
      next_q       <= '0;
      prev_ft_q    <= 1'b0;
      prev_exit_q  <= '0;
      last_valid_q <= 1'b0;
      last_ptr_q   <= '0;
    end else begin
      pos_t head_next;
      head_next = deliver_ready_i ? head_q + pos_t'(expect_count) : head_q;
      head_q <= head_next;

      // decoder writes
      for (int w = 0; w < DecodeWriteWidth; w++) begin
        if (wr_valid_i[w]) begin
          filled_q[wr_i[w].slot.idx] <= 1'b1;
          fault_q[wr_i[w].slot.idx]  <= wr_i[w].uop.uclass == UcFault;
          tag_q[wr_i[w].slot.idx]    <= wr_i[w].uop.imm[TagWidth-1:0];
        end
      end

      // placeholders, filled at once on the fast path
      for (int i = 0; i < UopqDepth; i++) begin
        logic [UopqIdxWidth-1:0] place;
        place = UopqIdxWidth'(i) - index(tail_q);
        if (alloc_fire && int'(place) < int'(offer.count)) begin
          filled_q[i] <= fast_next;
          fault_q[i]  <= fast_next && fast_uops_i[place].uclass == UcFault;
          owner_q[i]  <= offer.ptr;
          tag_q[i]    <= fast_uops_i[place].imm[TagWidth-1:0];
        end
      end
      if (alloc_fire) begin
        tail_q               <= tail_q + pos_t'(offer.count);
        end_q[offer.ptr.idx] <= tail_q + pos_t'(offer.count);
        next_q               <= ftq_inc(offer.ptr);
        prev_ft_q            <= offer.fell_through;
        prev_exit_q          <= offer.exit_pc;
        last_valid_q         <= 1'b1;
        last_ptr_q           <= offer.ptr;
      end

      if (squash_i.valid && squash_i.all) begin
        tail_q       <= head_next;
        next_q       <= ftq_inc(squash_i.keep_ptr);
        prev_ft_q    <= 1'b0;
        last_valid_q <= 1'b0;
      end else if (squash_i.valid) begin
        if (drops_entries) begin
          tail_q <= end_q[squash_i.keep_ptr.idx];
        end
        if (ftq_younger(next_q, ftq_inc(squash_i.keep_ptr))) begin
          next_q <= ftq_inc(squash_i.keep_ptr);
        end
        if (last_valid_q && ftq_younger(last_ptr_q, squash_i.keep_ptr)) begin
          prev_ft_q  <= 1'b0;
          last_ptr_q <= squash_i.keep_ptr;
        end
      end

      if (squash_i.valid && squash_i.all) begin
        stop_q <= 1'b0;
      end else if (deliver_ready_i && expect_fault) begin
        stop_q <= 1'b1;
      end
    end
  end

  assign head_o = head_q;
  assign tail_o = tail_q;
  assign filled_o = filled_q;
  assign owner_o = owner_q;
  assign next_o = next_q;
  assign deliver_count_o = expect_count;
  assign deliver_last_owner_o = expect_last_owner;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Yosys takes only immediate assertions, so the proof checks each expression
  // every cycle out of reset, and simulation checks the same one as a property.
`ifdef FORMAL
  `define CU_UOPQ_PROP(__name, __expr) \
  always_comb if (rst_ni) __name : assert (__expr);
`else
  `define CU_UOPQ_PROP(__name, __expr) \
  __name : assert property (@(posedge clk_i) disable iff (!rst_ni) (__expr)) \
    else $error("[ASSERT FAILED] %m %s", `"__name`");
`endif

  // allocation
  `CU_UOPQ_PROP(AllocInOrder,
                !(alloc_valid_i && alloc_ready_o && !slow_dropped) || alloc_i.ptr == next_q)
  `CU_UOPQ_PROP(FastInOrder,
                !(fast_valid_i && fast_ready_o && !fast_dropped) || fast_i.ptr == next_q)
  `CU_UOPQ_PROP(OnePathAtOnce, !(alloc_valid_i && alloc_ready_o && fast_valid_i && fast_ready_o))
  `CU_UOPQ_PROP(AllocFits, !(alloc_ready_o || fast_ready_o) || room)
  `CU_UOPQ_PROP(AllocProgress, alloc_ready_o == (slow_next && block_room && !mismatch))
  `CU_UOPQ_PROP(FastProgress, fast_ready_o == (fast_next && block_room && !mismatch))
  `CU_UOPQ_PROP(AllocSlot, to_pos(alloc_slot_o) == tail_q)
  `CU_UOPQ_PROP(ContinuityRefusal, cont_valid_o == ((slow_next || fast_next) && mismatch))
  `CU_UOPQ_PROP(ContinuityPointer, !cont_valid_o || cont_o.ptr == next_q)

  // delivery
  logic head_filled;
  assign head_filled = filled_q[index(head_q)];

  `CU_UOPQ_PROP(DeliverLanes, deliver_valid_o == expect_valid)
  `CU_UOPQ_PROP(DeliverProgress, !(used != '0 && head_filled && !stop_q) || deliver_valid_o[0])
  `CU_UOPQ_PROP(DeliverCount, ev_uops_o == (deliver_ready_i ? expect_count : '0))

  for (genvar n = 0; n < DeliverWidth; n++) begin : g_lane
    `CU_UOPQ_PROP(DeliverEntry,
                  !deliver_valid_o[n] || deliver_uop_o[n].imm[TagWidth-1:0] == lane_tag[n])
    `CU_UOPQ_PROP(DeliverOwner, !deliver_valid_o[n] || deliver_uop_o[n].ftq == lane_owner[n])
  end

  // Model check: owners never fall from the head, so a squash drops a suffix. We
  // compare each slot with the one before it, which is cheaper for the proof than
  // counting places from the head.
  for (genvar i = 0; i < UopqDepth; i++) begin : g_owner
    logic     [UopqIdxWidth-1:0] offset;
    ftq_ptr_t                    older;
    assign offset = UopqIdxWidth'(i) - index(head_q);
    assign older  = owner_q[(i+UopqDepth-1)%UopqDepth];
    `CU_UOPQ_PROP(ModelOwnerOrder, !(offset != '0 && pos_t'(offset) < used) || !ftq_younger(
                  older, owner_q[i]))
  end

  // model check: a squash splits the queue where the kept block ends, so with
  // the order above exactly the younger blocks go
  pos_t     split;
  ftq_ptr_t before_split;
  ftq_ptr_t at_split;
  logic     older_kept;
  logic     younger_dropped;
  assign split = end_q[squash_i.keep_ptr.idx];
  assign before_split = owner_q[index(split-1'b1)];
  assign at_split = owner_q[index(split)];
  assign older_kept = split == head_q || !ftq_younger(before_split, squash_i.keep_ptr);
  assign younger_dropped = split == tail_q || ftq_younger(at_split, squash_i.keep_ptr);

  `CU_UOPQ_PROP(ModelSquashSplit,
                !drops_entries || ((split - head_q) <= used && older_kept && younger_dropped))

  `undef CU_UOPQ_PROP

endmodule
