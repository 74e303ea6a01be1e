// Geometry data delay line

module otf_geom_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    input  logic             clk,
    input  logic [Width-1:0] in,
    output logic [Width-1:0] out
);

  logic [Depth-1:0][Width-1:0] stage;

  // Shift one stage per cycle
  always_ff @(posedge clk) begin
    stage[0] <= in;
    for (int unsigned i = 1; i < Depth; i++) stage[i] <= stage[i-1];
  end

  assign out = stage[Depth-1];

endmodule
