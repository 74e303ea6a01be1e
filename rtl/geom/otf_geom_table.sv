// Geometry module table

module otf_geom_table
  import otf_pkg::*;
  import otf_geom_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic        [GeomBlocks-1:0][ LayerW-1:0] blk_layer,
    input  logic        [ NumLayers-1:0]              lane_valid,
    input  logic        [ NumLayers-1:0][ModuleW-1:0] lane_module,
    input  logic                                      tab_req,
    input  logic                                      tab_we,
    input  logic        [   ModuleW-1:0]              tab_addr,
    input  logic        [GeomEntryW-1:0]              tab_wdata,
    output logic                                      tab_rvalid,
    output logic        [GeomEntryW-1:0]              tab_rdata,
    output geom_entry_t [ NumLayers-1:0]              entry
);

  localparam int unsigned EntryAddrW = ModuleW - GeomBlockW;

  logic [GeomBlocks-1:0][GeomEntryW-1:0] block_rdata;
  logic [NumLayers-1:0][GeomBlockW-1:0] lane_block_q;
  logic [GeomBlockW-1:0] tab_block_q;
  logic tab_read;
  logic tab_read_q;

  // One port per block, serving the owning lane or a table access
  for (genvar b = 0; b < GeomBlocks; b++) begin : g_block
    logic owned;
    logic [ModuleW-1:0] owner_module;
    logic owner_hit;
    logic tab_hit;
    logic ram_ce;
    logic ram_we;
    logic [EntryAddrW-1:0] ram_addr;

    assign owned = blk_layer[b] < LayerW'(NumLayers);
    assign owner_module = owned ? lane_module[blk_layer[b]] : '0;
    assign owner_hit = owned && lane_valid[blk_layer[b]]
        && (owner_module[ModuleW-1:EntryAddrW] == GeomBlockW'(b));
    assign tab_hit = tab_req && (tab_addr[ModuleW-1:EntryAddrW] == GeomBlockW'(b));

    // Table accesses take the port, and come only while no hit is in flight
    assign ram_ce = tab_hit || owner_hit;
    assign ram_we = tab_hit && tab_we;
    assign ram_addr = tab_hit ? tab_addr[EntryAddrW-1:0] : owner_module[EntryAddrW-1:0];

    otf_ram_sp #(
        .Depth(GeomBlockDepth),
        .Width(GeomEntryW)
    ) u_ram (
        .clk  (clk),
        .ce   (ram_ce),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(tab_wdata),
        .rdata(block_rdata[b])
    );
  end

  // Select each lane's block one cycle after the read
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NumLayers; l++) begin
      lane_block_q[l] <= lane_module[l][ModuleW-1:EntryAddrW];
      entry[l] <= block_rdata[lane_block_q[l]];
    end
    tab_block_q <= tab_addr[ModuleW-1:EntryAddrW];
    tab_rdata   <= block_rdata[tab_block_q];
  end

  // Return read data two cycles after the request
  assign tab_read = tab_req && !tab_we;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tab_read_q <= 1'b0;
      tab_rvalid <= 1'b0;
    end else begin
      tab_read_q <= tab_read;
      tab_rvalid <= tab_read_q;
    end
  end

endmodule
