// Single-port RAM wrapper

module otf_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

`ifdef OTF_ASAP7_MACROS
  // Macro shape by depth
  localparam int unsigned MacroDepth = (Depth <= 128) ? 128 : 256;
  localparam int unsigned MacroWidth = (Depth <= 128) ? 64 : 128;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned DepthTiles = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned TileSelW = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;

  logic [DepthTiles-1:0][WidthTiles*MacroWidth-1:0] tile_rdata;
  logic [WidthTiles*MacroWidth-1:0] wdata_pad;
  logic [TileSelW-1:0] tile_q;

  assign wdata_pad = {{(WidthTiles * MacroWidth - Width) {1'b0}}, wdata};

  for (genvar d = 0; d < DepthTiles; d++) begin : g_depth
    logic tile_ce;

    if (DepthTiles > 1) begin : g_sel
      assign tile_ce = ce && (addr[AddrW-1:MacroAddrW] == TileSelW'(d));
    end else begin : g_one
      assign tile_ce = ce;
    end

    for (genvar w = 0; w < WidthTiles; w++) begin : g_width
      logic [MacroAddrW-1:0] tile_addr;
      logic [MacroWidth-1:0] tile_wdata;
      logic [MacroWidth-1:0] tile_out;
      logic tile_we;

      assign tile_we = tile_ce && we;
      assign tile_addr = MacroAddrW'(addr);
      assign tile_wdata = wdata_pad[w*MacroWidth+:MacroWidth];
      assign tile_rdata[d][w*MacroWidth+:MacroWidth] = tile_out;

      if (MacroDepth == 128) begin : g_ram128
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .rd_out (tile_out),
            .we_in  (tile_we),
            .ce_in  (tile_ce),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata)
        );
      end else begin : g_ram256
        fakeram_256x128 u_macro (
            .clk    (clk),
            .rd_out (tile_out),
            .we_in  (tile_we),
            .ce_in  (tile_ce),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata)
        );
      end
    end
  end

  // Select the tile read last cycle
  if (DepthTiles > 1) begin : g_rsel
    always_ff @(posedge clk) begin
      if (ce && !we) tile_q <= addr[AddrW-1:MacroAddrW];
    end
  end else begin : g_rsel_one
    assign tile_q = '0;
  end

  assign rdata = tile_rdata[tile_q][Width-1:0];

`else
  // Behavioural model
  logic [Width-1:0] mem[Depth];

  // Plain always so that the random fill below may also write the array
  always @(posedge clk) begin
    if (ce) begin
      if (we) mem[addr] <= wdata;
      else rdata <= mem[addr];
    end
  end

`ifndef SYNTHESIS
  // Start from random contents so that no test relies on power-up values
  initial begin
    for (int unsigned i = 0; i < Depth; i++) begin
      for (int unsigned b = 0; b < Width; b++) mem[i][b] = 1'($urandom);
    end
  end
`endif
`endif

endmodule
