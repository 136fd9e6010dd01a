`include "cu_assert.svh"

// Simulation model of the ASAP7 fakeram_256x128 macro, written from its Liberty pin list
module fakeram_256x128 #(
    localparam int unsigned Depth = 256,
    localparam int unsigned Width = 128,
    localparam int unsigned AddrWidth = 8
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
