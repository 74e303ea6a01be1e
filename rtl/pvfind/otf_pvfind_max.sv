// Two levels of the window maximum tree

module otf_pvfind_max
  import otf_pkg::*;
#(
    parameter  int unsigned NUM_IN = 4,
    localparam int unsigned NumOut = NUM_IN / 4
) (
    input  logic                          clk,
    input  logic [NUM_IN-1:0][PvSumW-1:0] in_sum,
    input  logic [NUM_IN-1:0][PvBinW-1:0] in_index,
    output logic [NumOut-1:0][PvSumW-1:0] out_sum,
    output logic [NumOut-1:0][PvBinW-1:0] out_index
);

  if (NUM_IN % 4 != 0) begin : g_size_check
    $error("otf_pvfind_max: NUM_IN must be a multiple of 4");
  end

  logic [2*NumOut-1:0][PvSumW-1:0] mid_sum;
  logic [2*NumOut-1:0][PvBinW-1:0] mid_index;

  // Keep the lower window unless the upper one is strictly larger
  always_comb begin
    for (int n = 0; n < 2 * NumOut; n++) begin
      if (in_sum[2*n+1] > in_sum[2*n]) begin
        mid_sum[n]   = in_sum[2*n+1];
        mid_index[n] = in_index[2*n+1];
      end else begin
        mid_sum[n]   = in_sum[2*n];
        mid_index[n] = in_index[2*n];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < NumOut; n++) begin
      if (mid_sum[2*n+1] > mid_sum[2*n]) begin
        out_sum[n]   <= mid_sum[2*n+1];
        out_index[n] <= mid_index[2*n+1];
      end else begin
        out_sum[n]   <= mid_sum[2*n];
        out_index[n] <= mid_index[2*n];
      end
    end
  end

endmodule
