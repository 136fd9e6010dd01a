`include "cu_assert.svh"

// One-port RAM wrapper: one access a cycle, no write mask, read data one cycle
// later. When the synthesis script defines CU_ASAP7_MACROS, an array of more
// than 4,096 bits is built from one kind of ASAP7 fakeram macro, tiled in rows
// (depth) and columns (width). We take the kind whose tiling covers the least
// die area including the placement halo. Smaller arrays, and every array in
// simulation, use the behavioural model.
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

`ifdef CU_ASAP7_MACROS
  localparam int unsigned FlopMaxBits = 4096;

  // Macro kinds
  localparam int unsigned Kinds = 3;
  localparam int unsigned Kind64x256 = 0;
  localparam int unsigned Kind256x128 = 1;
  localparam int unsigned Kind512x8 = 2;
  localparam int unsigned KindIndexWidth = $clog2(Kinds);

  localparam longint unsigned KindDepth[Kinds] = '{64, 256, 512};
  localparam longint unsigned KindWidth[Kinds] = '{256, 128, 8};

  // Footprints in nm from the LEF files, with a 2 um halo on every side
  localparam longint unsigned HaloNm = 2000;
  localparam longint unsigned KindSizeX[Kinds] = '{33250, 16720, 4180};
  localparam longint unsigned KindSizeY[Kinds] = '{46800, 84000, 42000};

  function automatic longint unsigned tiling_area(logic [KindIndexWidth-1:0] kind);
    longint unsigned rows;
    longint unsigned columns;
    rows = (64'(Depth) + KindDepth[kind] - 1) / KindDepth[kind];
    columns = (64'(Width) + KindWidth[kind] - 1) / KindWidth[kind];
    return rows * columns * (KindSizeX[kind] + 2 * HaloNm) * (KindSizeY[kind] + 2 * HaloNm);
  endfunction

  function automatic int unsigned best_kind();
    logic [KindIndexWidth-1:0] best;
    best = '0;
    for (int unsigned kind = 1; kind < Kinds; kind++) begin
      if (tiling_area(KindIndexWidth'(kind)) < tiling_area(best)) begin
        best = KindIndexWidth'(kind);
      end
    end
    return 32'(best);
  endfunction

  localparam bit UseMacros = (Depth * Width) > FlopMaxBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
`ifdef CU_ASAP7_MACROS
    // Tiling
    localparam int unsigned Kind = best_kind();
    localparam int unsigned MacroDepth = 32'(KindDepth[Kind]);
    localparam int unsigned MacroWidth = 32'(KindWidth[Kind]);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned TileWidth = Columns * MacroWidth;

    logic [MacroAddrWidth-1:0]                macro_addr;
    logic [     TileWidth-1:0]                macro_wdata;
    logic [          Rows-1:0]                row_req;
    logic [          Rows-1:0][TileWidth-1:0] row_rdata;
    logic [      RowWidth-1:0]                row_q;

    assign macro_wdata = TileWidth'(wdata_i);

    // Row select
    if (Rows > 1) begin : g_rows
      logic [RowWidth-1:0] row;

      assign macro_addr = addr_i[MacroAddrWidth-1:0];
      assign row = RowWidth'(addr_i >> MacroAddrWidth);

      for (genvar r = 0; r < Rows; r++) begin : g_row_req
        assign row_req[r] = req_i && (row == RowWidth'(r));
      end

      // The wrapper has no reset port, so row_q starts unknown. The read data
      // is undefined until the first read anyway.
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          row_q <= row;
        end
      end
    end else begin : g_one_row
      assign macro_addr = MacroAddrWidth'(addr_i);
      assign row_req = req_i;
      assign row_q = '0;
    end

    // Macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (Kind == Kind64x256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_req[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Kind == Kind256x128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (row_req[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Kind == Kind512x8) begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (clk_i),
              .ce_in  (row_req[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Read data
    assign rdata_o = row_rdata[row_q][Width-1:0];
`endif
  end else begin : g_flop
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
  end

  `CU_ASSERT(AddrInRange, req_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)
  `CU_ASSERT_KNOWN(ReqKnown, req_i, clk_i, 1'b1)

endmodule
