// Types of the micro-op cache fill unit

// block records and closed-window queue entries, made smaller by the reduced build
`ifndef CU_FILL_RECORDS
`define CU_FILL_RECORDS 8
`endif
`ifndef CU_FILL_QUEUE_DEPTH
`define CU_FILL_QUEUE_DEPTH 4
`endif

package cu_uc_fill_pkg;

  import cu_pkg::*;
  import cu_uc_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // block records waiting for their micro-ops, and how many of them one cycle
  // of decoder writes can reach
  localparam int unsigned FillRecords = `CU_FILL_RECORDS;
  localparam int unsigned FillRecReach = 4;
  // windows started by one cycle of decoder writes
  localparam int unsigned FillNewWindows = 2;
  localparam int unsigned FillWindowSelWidth = $clog2(FillNewWindows + 1);
  // micro-op ring shared by the open and the closed windows
  localparam int unsigned FillRingDepth = 32;
  localparam int unsigned FillRingIdxWidth = $clog2(FillRingDepth);
  localparam int unsigned FillRingPtrWidth = FillRingIdxWidth + 1;
  // closed windows waiting for the writer
  localparam int unsigned FillQueueDepth = `CU_FILL_QUEUE_DEPTH;
  // cycles without decoder writes after which the open window is closed
  localparam int unsigned FillIdleClose = 4;
  localparam int unsigned FillIdleWidth = $clog2(FillIdleClose + 1);
  // kills reported by the I-cache in one cycle (eviction and invalidation)
  localparam int unsigned FillKills = 2;
  // windows between the tag read grant and the last line write
  localparam int unsigned FillInFlight = 3;

  localparam int unsigned WindowAddrWidth = PaddrWidth - UcIndexLow;
  localparam int unsigned WindowUopCntWidth = $clog2(MaxBlockUops + 1);
  localparam int unsigned LineCntWidth = $clog2(UcMaxWindowLines + 1);
  // one bit per pair of ways in the age matrix of a bank row
  localparam int unsigned LruPairs = UcWays * (UcWays - 1) / 2;

  typedef logic [WindowAddrWidth-1:0] window_addr_t;
  typedef logic [FillRingPtrWidth-1:0] ring_ptr_t;
  typedef logic [LruPairs-1:0] lru_age_t;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  // Slow-path block as the fill unit keeps it. w0 is the physical window of the
  // block start and w1 the window after it; way_lo and way_hi are the I-cache
  // ways of their lines.
  typedef struct packed {
    ftq_ptr_t                    ptr;
    window_addr_t                w0;
    window_addr_t                w1;
    logic [IcacheWayWidth-1:0]   way_lo;
    logic [IcacheWayWidth-1:0]   way_hi;
    logic                        hi_used;
    logic [BlockUopCntWidth-1:0] count;
    logic                        cacheable;
  } fill_rec_t;

  // Decoder write as the fill unit keeps it
  typedef struct packed {
    ftq_ptr_t ptr;
    // virtual address bit 5, which tells the block's first window from its second
    logic     odd;
    fault_e   fault;
    br_type_e kind;
    uc_uop_t  uop;
  } fill_lane_t;

  // Where the write stream stands after the last decoder write
  typedef struct packed {
    logic                          live;
    // the last micro-op was the first half of a cracked AMO
    logic                          half;
    ftq_ptr_t                      ptr;
    window_addr_t                  addr;
    logic [IcacheWayWidth-1:0]     owner_way;
    logic [UcParcelWidth-1:0]      parcel;
    logic [UcEndWidth-1:0]         end_parcel;
    logic [FillWindowSelWidth-1:0] window;
  } fill_scan_t;

  // Window of contiguous instructions collected for one write. The micro-ops
  // sit in the ring from ring_start on, count of them.
  typedef struct packed {
    window_addr_t                                addr;
    logic [IcacheWayWidth-1:0]                   owner_way;
    logic                                        next_valid;
    logic [IcacheWayWidth-1:0]                   next_way;
    logic [UcParcelWidth-1:0]                    first;
    logic [UcEndWidth-1:0]                       last_end;
    logic [UcWindowParcels-1:0]                  starts;
    logic [UcWindowParcels-1:0]                  cracks;
    logic [UcWindowParcels-1:0][BrTypeWidth-1:0] kinds;
    ring_ptr_t                                   ring_start;
    logic [WindowUopCntWidth-1:0]                count;
  } fill_window_t;

  // One line of a planned write
  typedef struct packed {
    logic [UcWayWidth-1:0]        way;
    logic [WindowUopCntWidth-1:0] offset;
    logic [UcParcelWidth-1:0]     first;
    logic [UcEndWidth-1:0]        last_end;
    logic [UcWindowParcels-1:0]   starts;
    logic [UcWindowParcels-1:0]   cracks;
  } fill_line_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // The helpers take whole window addresses and read only the bits they need.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic uc_index_t window_index(window_addr_t addr);
    uc_index_t index;
    index.bank = addr[0];
    index.row  = addr[UcRowWidth:1];
    return index;
  endfunction

  function automatic logic [UcTagWidth-1:0] window_ptag(window_addr_t addr);
    return addr[WindowAddrWidth-1:UcRowWidth+1];
  endfunction

  // I-cache set of the 64-byte line holding the window
  function automatic logic [IcacheSetWidth-1:0] window_set(window_addr_t addr);
    return addr[IcacheSetWidth:1];
  endfunction

  // A kill of (set, way) hits the window's own line or the line its last
  // instruction straddles into. The I-cache reports up to two kills a cycle.
  function automatic logic window_killed(fill_window_t window, logic [FillKills-1:0] kill_valid,
                                         logic [FillKills-1:0][IcacheSetWidth-1:0] kill_set,
                                         logic [FillKills-1:0][IcacheWayWidth-1:0] kill_way);
    logic [IcacheSetWidth-1:0] set;
    logic                      hit;
    set = window_set(window.addr);
    hit = 1'b0;
    for (int k = 0; k < FillKills; k++) begin
      if (kill_valid[k] && ((set == kill_set[k] && window.owner_way == kill_way[k]) ||
                            (window.next_valid && set + 1'b1 == kill_set[k] &&
                             window.next_way == kill_way[k]))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Parcels lo to hi - 1 of a window; hi runs to 17 and is capped at 16
  function automatic logic [UcWindowParcels-1:0] parcel_mask(logic [UcEndWidth-1:0] lo,
                                                             logic [UcEndWidth-1:0] hi);
    logic [UcWindowParcels-1:0] mask;
    for (int p = 0; p < UcWindowParcels; p++) begin
      mask[p] = (UcEndWidth'(p) >= lo) && (UcEndWidth'(p) < hi);
    end
    return mask;
  endfunction

  // Bit of the age matrix that holds the order of ways i < j. Rows of the
  // upper triangle are counted with a shift, since the product is even.
  function automatic int unsigned lru_pair(int unsigned i, int unsigned j);
    return ((i * (2 * UcWays - i - 1)) >> 1) + j - i - 1;
  endfunction

  // Way i was used less recently than way j
  function automatic logic lru_older(lru_age_t age, int unsigned i, int unsigned j);
    if (i == j) return 1'b0;
    if (i < j) return age[lru_pair(i, j)];
    return !age[lru_pair(j, i)];
  endfunction

endpackage
