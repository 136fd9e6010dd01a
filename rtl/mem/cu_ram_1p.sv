`include "cu_assert.svh"

// One-port RAM wrapper: one access a cycle, no write mask, read data one cycle later
module cu_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Behavioural model. Like the PDK's macros, the read data is held until the
  // next read and is unknown after a write, so no caller may rely on it then.
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end else if (req_i && we_i) begin
      rdata_q <= 'x;
    end
  end

  assign rdata_o = rdata_q;

  `CU_ASSERT(AddrInRange, req_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)
  `CU_ASSERT_KNOWN(ReqKnown, req_i, clk_i, 1'b1)

endmodule
