// Two-port RAM wrapper, one read and one write port

module otf_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [Width-1:0] wdata,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata
);

`ifdef OTF_ASAP7_MACROS
  // Macro shape by depth
  localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = (Depth <= 32) ? 46 : 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned DepthTiles = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned TileSelW = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;

  logic [DepthTiles-1:0][WidthTiles*MacroWidth-1:0] tile_rdata;
  logic [WidthTiles*MacroWidth-1:0] wdata_pad;
  logic [TileSelW-1:0] rtile_q;

  assign wdata_pad = {{(WidthTiles * MacroWidth - Width) {1'b0}}, wdata};

  for (genvar d = 0; d < DepthTiles; d++) begin : g_depth
    logic tile_we;
    logic tile_re;

    if (DepthTiles > 1) begin : g_sel
      assign tile_we = we && (waddr[AddrW-1:MacroAddrW] == TileSelW'(d));
      assign tile_re = re && (raddr[AddrW-1:MacroAddrW] == TileSelW'(d));
    end else begin : g_one
      assign tile_we = we;
      assign tile_re = re;
    end

    for (genvar w = 0; w < WidthTiles; w++) begin : g_width
      logic [MacroAddrW-1:0] tile_waddr;
      logic [MacroAddrW-1:0] tile_raddr;
      logic [MacroWidth-1:0] tile_wdata;
      logic [MacroWidth-1:0] tile_out;

      assign tile_waddr = MacroAddrW'(waddr);
      assign tile_raddr = MacroAddrW'(raddr);
      assign tile_wdata = wdata_pad[w*MacroWidth+:MacroWidth];
      assign tile_rdata[d][w*MacroWidth+:MacroWidth] = tile_out;

      if (MacroDepth == 32) begin : g_rf32
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(tile_out),
            .wen_in   (tile_we),
            .ren_in   (tile_re),
            .raddr_in (tile_raddr),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wdata),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end else if (MacroDepth == 64) begin : g_rf64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(tile_out),
            .wen_in   (tile_we),
            .ren_in   (tile_re),
            .raddr_in (tile_raddr),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wdata),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end else begin : g_rf128
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(tile_out),
            .wen_in   (tile_we),
            .ren_in   (tile_re),
            .raddr_in (tile_raddr),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wdata),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end
    end
  end

  // Select the tile read last cycle
  if (DepthTiles > 1) begin : g_rsel
    always_ff @(posedge clk) begin
      if (re) rtile_q <= raddr[AddrW-1:MacroAddrW];
    end
  end else begin : g_rsel_one
    assign rtile_q = '0;
  end

  assign rdata = tile_rdata[rtile_q][Width-1:0];

`else
  // Behavioural model
  logic [Width-1:0] mem[Depth];

  // Plain always so that the random fill below may also write the array
  always @(posedge clk) begin
    if (we) mem[waddr] <= wdata;
  end

  always_ff @(posedge clk) begin
    if (re) rdata <= mem[raddr];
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
