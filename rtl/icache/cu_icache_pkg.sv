// Internal types of the instruction cache
package cu_icache_pkg;

  import cu_pkg::*;

  // geometry
  localparam int unsigned NumHalves = 2;
  localparam int unsigned HalfLo = 0;
  localparam int unsigned HalfHi = 1;
  localparam int unsigned HalfSelBit = $clog2(HalfLineBytes);
  localparam int unsigned TagParities = 2;
  localparam int unsigned ParitySets = IcacheSets / TagParities;
  localparam int unsigned ParityIdxWidth = IcacheSetWidth - 1;
  localparam int unsigned LruWidth = IcacheWays - 1;
  localparam int unsigned LruLevels = IcacheWayWidth;

  // cycles a ready fill waits for an idle fetch port before it takes one
  localparam int unsigned FillWaitCycles = 4;
  localparam int unsigned FillWaitWidth = $clog2(FillWaitCycles + 1);

  // MSHRs a prefetch never takes
  localparam int unsigned DemandReserve = NumMshrs / 4;
  localparam int unsigned MshrCountWidth = $clog2(NumMshrs + 1);

  // kill outputs to the micro-op cache
  localparam int unsigned KillPorts = 2;

  // missed lines of one request
  localparam int unsigned MissCountWidth = 2;

  typedef logic [IcacheTagWidth-1:0] tag_t;
  typedef logic [IcacheSetWidth-1:0] set_t;

  typedef struct packed {
    tag_t tag;
    set_t set;
  } line_addr_t;
  typedef logic [IcacheWayWidth-1:0] way_t;
  typedef logic [IcacheWays-1:0] way_mask_t;
  typedef logic [ParityIdxWidth-1:0] parity_idx_t;
  typedef logic [LruWidth-1:0] lru_t;
  typedef logic [MshrIdxWidth-1:0] mshr_idx_t;
  typedef logic [AxiBeatsPerLine-1:0] beat_mask_t;

  // one MSHR, without its line buffer
  typedef struct packed {
    logic       valid;
    line_addr_t line;
    logic       demand;
    logic       prefetch;
    logic       stale;
    logic       fenced;
    logic       sent;
    beat_mask_t beats;
    logic       err;
  } mshr_t;

  // one half-line of the waiting fetch request
  typedef struct packed {
    logic       need;
    line_addr_t line;
    logic       upper;
    way_mask_t  hit_way;
    logic       done;
    logic       err;
    logic       bound;
    logic       stale;
  } demand_half_t;

  // Tree pseudo-LRU. Node n has children 2n+1 and 2n+2, and a set bit points
  // to the upper half as the less recently used side.
  function automatic way_t lru_victim(lru_t lru);
    way_t way;
    int unsigned node;
    node = 0;
    for (int unsigned level = 0; level < LruLevels; level++) begin
      way[LruLevels-1-level] = lru[node];
      node = 2 * node + 1 + 32'(lru[node]);
    end
    return way;
  endfunction

  function automatic lru_t lru_touch(lru_t lru, way_t way);
    lru_t next;
    int unsigned node;
    next = lru;
    node = 0;
    for (int unsigned level = 0; level < LruLevels; level++) begin
      next[node] = ~way[LruLevels-1-level];
      node = 2 * node + 1 + 32'(way[LruLevels-1-level]);
    end
    return next;
  endfunction

  function automatic way_t way_encode(way_mask_t mask);
    way_t way;
    way = '0;
    for (int unsigned w = 0; w < IcacheWays; w++) begin
      if (mask[w]) way = way | way_t'(w);
    end
    return way;
  endfunction

  function automatic way_t first_way(way_mask_t mask);
    way_t way;
    way = '0;
    for (int w = IcacheWays - 1; w >= 0; w--) begin
      if (mask[w]) way = way_t'(w);
    end
    return way;
  endfunction

endpackage
