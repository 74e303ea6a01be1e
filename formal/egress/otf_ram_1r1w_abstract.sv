// Two-port RAM, formal abstraction

`ifndef OTF_RAM_KEEP
`define OTF_RAM_KEEP 4
`endif

module otf_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 64,
    parameter  int unsigned KEEP  = `OTF_RAM_KEEP,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned KeepW = (KEEP > 1) ? $clog2(KEEP) : 1
) (
    input  logic             clk,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [Width-1:0] wdata,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata
);

  // Store only the lowest KEEP words to keep the proof small. A read above them returns a free value, which
  // covers whatever the full RAM would return there.
  logic [KEEP-1:0][Width-1:0] mem;
  (* anyseq *) logic [Width-1:0] free_data;

  always_ff @(posedge clk) begin
    if (we && (waddr < AddrW'(KEEP))) mem[KeepW'(waddr)] <= wdata;
  end

  always_ff @(posedge clk) begin
    if (re) rdata <= (raddr < AddrW'(KEEP)) ? mem[KeepW'(raddr)] : free_data;
  end

endmodule
