// Saturating window sums of the vertex finder

module otf_pvfind_window
  import otf_pkg::*, otf_pvfind_pkg::*;
#(
    parameter int unsigned NUM_BINS = PvBins
) (
    input  logic                                clk,
    input  pv_bin_t [ NUM_BINS-1:0]             histogram,
    input  logic    [PvWindowW-1:0]             window,
    output logic    [ NUM_BINS-1:0][PvSumW-1:0] sums
);

  localparam logic [PvSumW-1:0] SumMax = '1;
  // Starts near the top read up to six histogram past the last one, which count as empty
  localparam int unsigned Padded = NUM_BINS + PvWindowMax - 1;
  localparam int unsigned Pairs = NUM_BINS + 4;

  logic [Padded-1:0][PvSumW-1:0] weight;
  logic [ Pairs-1:0][PvSumW-1:0] pair_q;

  function automatic logic [PvSumW-1:0] saturate(input logic [PvSumW+1:0] value);
    return (value > (PvSumW + 2)'(SumMax)) ? SumMax : value[PvSumW-1:0];
  endfunction

  always_comb begin
    for (int b = 0; b < Padded; b++) weight[b] = (b < NUM_BINS) ? histogram[b].weight : '0;
  end

  // Sum each pair of neighbouring histogram
  always_ff @(posedge clk) begin
    for (int i = 0; i < Pairs; i++) begin
      pair_q[i] <= saturate((PvSumW + 2)'(weight[i]) + (PvSumW + 2)'(weight[i+1]));
    end
  end

  // Combine two pairs, a pair and a single bin as the window bits ask
  for (genvar i = 0; i < NUM_BINS; i++) begin : g_start
    logic [PvSumW-1:0] quad_low;
    logic [PvSumW-1:0] quad_high;
    logic [PvSumW-1:0] pair;
    logic [PvSumW-1:0] single;

    assign quad_low  = window[2] ? pair_q[i] : '0;
    assign quad_high = window[2] ? pair_q[i+2] : '0;

    always_comb begin
      pair = '0;
      if (window[1]) pair = window[2] ? pair_q[i+4] : pair_q[i];
      single = '0;
      if (window[0]) begin
        case (window[2:1])
          2'b00:   single = weight[i];
          2'b01:   single = weight[i+2];
          2'b10:   single = weight[i+4];
          default: single = weight[i+6];
        endcase
      end
    end

    always_ff @(posedge clk) begin
      sums[i] <= saturate((PvSumW + 2)'(quad_low) + (PvSumW + 2)'(quad_high) + (PvSumW + 2)'(pair) +
                          (PvSumW + 2)'(single));
    end
  end

endmodule
