// Geometry control delay line

module otf_geom_valid_pipe #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] in,
    output logic [Width-1:0] out,
    output logic             busy
);

  logic [Depth-1:0][Width-1:0] stage;

  // Shift one stage per cycle, cleared by reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage[0] <= in;
      for (int unsigned i = 1; i < Depth; i++) stage[i] <= stage[i-1];
    end
  end

  assign out  = stage[Depth-1];
  assign busy = |stage;

endmodule
