// Vectoring CORDIC

module otf_geom_cordic
  import otf_geom_pkg::*;
(
    input  logic                      clk,
    input  logic signed [CordicW-1:0] x_in,
    input  logic signed [CordicW-1:0] y_in,
    input  logic        [ AngleW-1:0] angle_in,
    output logic signed [CordicW-1:0] x_out,
    output logic        [ AngleW-1:0] angle_out
);

  logic signed [CordicW-1:0] x[CordicIters+1];
  logic signed [CordicW-1:0] y[CordicIters];
  logic [AngleW-1:0] angle[CordicIters+1];

  assign x[0] = x_in;
  assign y[0] = y_in;
  assign angle[0] = angle_in;

  // One iteration per stage, turning the vector towards the x axis
  for (genvar i = 0; i < CordicIters; i++) begin : g_iter
    logic upper;

    assign upper = !y[i][CordicW-1];

    always_ff @(posedge clk) begin
      if (upper) begin
        x[i+1] <= x[i] + (y[i] >>> i);
        angle[i+1] <= angle[i] + CordicAtan[i];
      end else begin
        x[i+1] <= x[i] - (y[i] >>> i);
        angle[i+1] <= angle[i] - CordicAtan[i];
      end
    end

    // The last stage needs no y
    if (i < CordicIters - 1) begin : g_y
      always_ff @(posedge clk) begin
        if (upper) y[i+1] <= y[i] - (x[i] >>> i);
        else y[i+1] <= y[i] + (x[i] >>> i);
      end
    end
  end

  assign x_out = x[CordicIters];
  assign angle_out = angle[CordicIters];

endmodule
