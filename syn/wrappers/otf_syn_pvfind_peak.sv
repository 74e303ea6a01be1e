// Window sum and maximum layout wrapper

module otf_syn_pvfind_peak
  import otf_pkg::*, otf_pvfind_pkg::*;
#(
    parameter  int unsigned NUM_BINS = 64,
    localparam int unsigned BinW     = $clog2(NUM_BINS)
) (
    input logic clk,
    input logic [NUM_BINS-1:0][PvSumW-1:0] histogram_weight,
    input logic [PvWindowW-1:0] search_window,
    output logic [PvSumW-1:0] best_sum,
    output logic [BinW-1:0] best_index
);

  pv_bin_t [NUM_BINS-1:0] histogram;
  logic [NUM_BINS-1:0][PvSumW-1:0] window_sums;
  logic [NUM_BINS-1:0][BinW-1:0] window_index;
  logic [NUM_BINS/4-1:0][PvSumW-1:0] max1_sum;
  logic [NUM_BINS/4-1:0][BinW-1:0] max1_index;
  logic [NUM_BINS/16-1:0][PvSumW-1:0] max2_sum;
  logic [NUM_BINS/16-1:0][BinW-1:0] max2_index;
  logic [NUM_BINS/64-1:0][PvSumW-1:0] max3_sum;
  logic [NUM_BINS/64-1:0][BinW-1:0] max3_index;

  // Window sums read the bin weights alone, the other fields tied off
  for (genvar b = 0; b < NUM_BINS; b++) begin : g_bin
    always_comb begin
      histogram[b] = '0;
      histogram[b].weight = histogram_weight[b];
    end
  end

  // Instances and connections as in otf_pvfind
  otf_pvfind_window #(
      .NUM_BINS(NUM_BINS)
  ) u_window (
      .clk   (clk),
      .histogram  (histogram),
      .window(search_window),
      .sums  (window_sums)
  );

  for (genvar i = 0; i < NUM_BINS; i++) begin : g_index
    assign window_index[i] = BinW'(i);
  end

  otf_pvfind_max #(
      .NUM_IN (NUM_BINS),
      .INDEX_W(BinW)
  ) u_max1 (
      .clk      (clk),
      .in_sum   (window_sums),
      .in_index (window_index),
      .out_sum  (max1_sum),
      .out_index(max1_index)
  );

  otf_pvfind_max #(
      .NUM_IN (NUM_BINS / 4),
      .INDEX_W(BinW)
  ) u_max2 (
      .clk      (clk),
      .in_sum   (max1_sum),
      .in_index (max1_index),
      .out_sum  (max2_sum),
      .out_index(max2_index)
  );

  otf_pvfind_max #(
      .NUM_IN (NUM_BINS / 16),
      .INDEX_W(BinW)
  ) u_max3 (
      .clk      (clk),
      .in_sum   (max2_sum),
      .in_index (max2_index),
      .out_sum  (max3_sum),
      .out_index(max3_index)
  );

  otf_pvfind_max #(
      .NUM_IN (NUM_BINS / 64),
      .INDEX_W(BinW)
  ) u_max4 (
      .clk      (clk),
      .in_sum   (max3_sum),
      .in_index (max3_index),
      .out_sum  (best_sum),
      .out_index(best_index)
  );

endmodule
