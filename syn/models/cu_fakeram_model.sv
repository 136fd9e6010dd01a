`include "cu_assert.svh"

// Behavioural model shared by the ASAP7 fakeram macro models
module cu_fakeram_model #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] mem_q[Depth];

  // The output holds the last read. A write leaves it unknown because the
  // Liberty model does not say what the macro drives then.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

  `CU_ASSERT_KNOWN(EnableKnown, ce_in, clk, 1'b1)
  `CU_ASSERT_KNOWN(WriteKnown, ce_in && we_in, clk, 1'b1)

endmodule
