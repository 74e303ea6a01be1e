// Two levels of the window maximum tree

module otf_pvfind_max
  import otf_pkg::*;
#(
    parameter  int unsigned NUM_IN  = 4,
    parameter  int unsigned INDEX_W = PvBinW,
    localparam int unsigned NumOut  = (NUM_IN + 3) / 4
) (
    input  logic                           clk,
    input  logic [NUM_IN-1:0][ PvSumW-1:0] in_sum,
    input  logic [NUM_IN-1:0][INDEX_W-1:0] in_index,
    output logic [NumOut-1:0][ PvSumW-1:0] out_sum,
    output logic [NumOut-1:0][INDEX_W-1:0] out_index
);

  // Fill a group of fewer than four windows with empty ones at index 0, which never win
  localparam int unsigned NumPadded = 4 * NumOut;

  logic [NumPadded-1:0][ PvSumW-1:0] sum;
  logic [NumPadded-1:0][INDEX_W-1:0] index;
  logic [ 2*NumOut-1:0][ PvSumW-1:0] mid_sum;
  logic [ 2*NumOut-1:0][INDEX_W-1:0] mid_index;

  assign sum   = (NumPadded * PvSumW)'(in_sum);
  assign index = (NumPadded * INDEX_W)'(in_index);

  // Keep the lower window unless the upper one is strictly larger
  always_comb begin
    for (int n = 0; n < 2 * NumOut; n++) begin
      if (sum[2*n+1] > sum[2*n]) begin
        mid_sum[n]   = sum[2*n+1];
        mid_index[n] = index[2*n+1];
      end else begin
        mid_sum[n]   = sum[2*n];
        mid_index[n] = index[2*n];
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
