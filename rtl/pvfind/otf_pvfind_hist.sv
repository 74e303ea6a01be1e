// Vertex finder z0 histogram

module otf_pvfind_hist
  import otf_pkg::*, otf_pvfind_pkg::*;
#(
    parameter int unsigned NUM_BINS = PvBins
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       clear,
    input  logic                                       track_valid,
    input  logic signed [         15:0]                z0,
    input  logic signed [         15:0]                qopt,
    input  logic                                       sat,
    input  logic        [ PvShiftW-1:0]                shift,
    input  logic        [PvBuckets-1:0][PvWeightW-1:0] weights,
    output pv_bin_t     [ NUM_BINS-1:0]                histogram
);

  localparam logic [PvSumW-1:0] WeightMax = '1;
  localparam int unsigned BinW = $clog2(NUM_BINS);
  localparam logic signed [15:0] HalfBins = 16'(NUM_BINS / 2);

  // Bin, offset and weight stage
  logic signed [15:0] zb;
  logic in_range;
  // Only the bits above the bucket width are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] qopt_abs;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(PvBuckets)-1:0] bucket;
  logic add_q;
  logic [BinW-1:0] bin_q;
  logic [PvOffsetW-1:0] offset_q;
  logic [PvWeightW-1:0] weight_q;

  // Broadcast stage
  logic [NUM_BINS-1:0] select_q;
  logic [PvSumW-1:0] add_weight_q;
  logic [PvProductW-1:0] product_q;

  // Place the track in its bin and take its weight
  assign zb = z0 >>> shift;
  assign in_range = (zb >= -HalfBins) && (zb <= HalfBins - 16'sd1);
  assign qopt_abs = qopt[15] ? 16'(-qopt) : 16'(qopt);
  assign bucket = qopt_abs[15] ? '1 : qopt_abs[14:11];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_q <= 1'b0;
    end else begin
      add_q <= track_valid && !sat && in_range;
    end
  end

  always_ff @(posedge clk) begin
    bin_q <= BinW'(zb + HalfBins);
    offset_q <= PvOffsetW'(z0 & ~(16'hFFFF << shift));
    weight_q <= weights[bucket];
  end

  // Decode the bin and form w * o
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_q <= '0;
    end else begin
      select_q <= NUM_BINS'(add_q) << bin_q;
    end
  end

  always_ff @(posedge clk) begin
    add_weight_q <= PvSumW'(weight_q);
    product_q <= weight_q * offset_q;
  end

  // Update each bin from the broadcast, saturating the weight sum
  for (genvar b = 0; b < NUM_BINS; b++) begin : g_bin
    logic [PvSumW:0] weight_sum;

    assign weight_sum = {1'b0, histogram[b].weight} + {1'b0, add_weight_q};

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        histogram[b] <= '0;
      end else if (select_q[b]) begin
        if (!weight_sum[PvSumW]) begin
          histogram[b].weight <= weight_sum[PvSumW-1:0];
          histogram[b].zsum   <= histogram[b].zsum + PvZSumW'(product_q);
        end else begin
          histogram[b].weight <= WeightMax;
        end
        histogram[b].count <= histogram[b].count + 1'b1;
      end
    end
  end

endmodule
