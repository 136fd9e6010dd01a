`include "cu_assert.svh"

// One copy of the instruction cache tags. Even and odd sets sit in separate
// arrays, each with one read port, so a fetch that runs into the next line
// reads both of its tags in one cycle. A fill writes one way of one set and
// needs no read first, because every way is its own word.
module cu_icache_tags
  import cu_pkg::*;
  import cu_icache_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  parity_idx_t                  rd_even_idx_i,
    input  parity_idx_t                  rd_odd_idx_i,
    output tag_t        [IcacheWays-1:0] rd_even_tag_o,
    output tag_t        [IcacheWays-1:0] rd_odd_tag_o,
    input  logic                         wr_en_i,
    input  set_t                         wr_set_i,
    input  way_t                         wr_way_i,
    input  tag_t                         wr_tag_i
);

  // Tags are not reset, because the valid bits beside them are.
  tag_t        even_q [IcacheWays][ParitySets];
  tag_t        odd_q  [IcacheWays][ParitySets];

  parity_idx_t wr_idx;
  logic        wr_odd;

  assign wr_idx = wr_set_i[IcacheSetWidth-1:1];
  assign wr_odd = wr_set_i[0];

  for (genvar w = 0; w < IcacheWays; w++) begin : gen_way
    always_ff @(posedge clk_i) begin
      if (wr_en_i && !wr_odd && (wr_way_i == way_t'(w))) begin
        even_q[w][wr_idx] <= wr_tag_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_en_i && wr_odd && (wr_way_i == way_t'(w))) begin
        odd_q[w][wr_idx] <= wr_tag_i;
      end
    end

    assign rd_even_tag_o[w] = even_q[w][rd_even_idx_i];
    assign rd_odd_tag_o[w]  = odd_q[w][rd_odd_idx_i];
  end

  `CU_ASSERT_KNOWN(WrEnKnown, wr_en_i)
  `CU_ASSERT(WrAddrKnown, wr_en_i |-> !$isunknown({wr_set_i, wr_way_i}))

endmodule
