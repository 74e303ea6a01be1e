// fakeram7_128x64 simulation model

module fakeram7_128x64 (
    input  logic        clk,
    output logic [63:0] rd_out,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in
);

  logic [63:0] mem[128];

  // Write or read, one per enabled cycle
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
