`include "cu_assert.svh"

// Replacement state of the micro-op cache: one age matrix per bank row. Fast-path
// reads and fill writes make their ways the most recent of the row.
module cu_uc_fill_lru
  import cu_pkg::*;
  import cu_uc_pkg::*;
  import cu_uc_fill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input uc_touch_t [UcBanks-1:0] touch_i,

    input logic                       write_valid_i,
    input uc_index_t                  write_index_i,
    input logic      [UcWayWidth-1:0] write_way_i,

    input  uc_index_t read_index_i,
    output lru_age_t  read_age_o
);

  localparam int unsigned Rows = UcBanks * UcRows;
  localparam int unsigned RowIdxWidth = $clog2(Rows);

  lru_age_t [Rows-1:0] age_q;
  lru_age_t [Rows-1:0] age_d;

  function automatic logic [RowIdxWidth-1:0] row_of(uc_index_t index);
    return {index.bank, index.row};
  endfunction

  // Touched ways per row
  logic [Rows-1:0][UcWays-1:0] touched;

  always_comb begin
    touched = '0;
    for (int t = 0; t < UcBanks; t++) begin
      if (touch_i[t].valid) touched[row_of(touch_i[t].index)] |= touch_i[t].ways;
    end
    if (write_valid_i) touched[row_of(write_index_i)][write_way_i] = 1'b1;
  end

  // A touched way becomes newer than every untouched way; the order among
  // touched ways, and among untouched ones, stays.
  always_comb begin
    age_d = age_q;
    for (int r = 0; r < Rows; r++) begin
      for (int unsigned i = 0; i < UcWays; i++) begin
        for (int unsigned j = i + 1; j < UcWays; j++) begin
          if (touched[r][i] && !touched[r][j]) age_d[r][lru_pair(i, j)] = 1'b0;
          if (touched[r][j] && !touched[r][i]) age_d[r][lru_pair(i, j)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      age_q <= age_d;
    end
  end

  assign read_age_o = age_q[row_of(read_index_i)];

  `CU_ASSERT_KNOWN(TouchKnown, {touch_i[0].valid, touch_i[1].valid})
  `CU_ASSERT_KNOWN(WriteKnown, write_valid_i)

endmodule
