// Weighted mean of the chosen window

module otf_pvfind_mean
  import otf_pkg::*, otf_pvfind_pkg::*;
#(
    parameter  int unsigned NUM_BINS = PvBins,
    localparam int unsigned BinW     = $clog2(NUM_BINS)
) (
    input  logic                           clk,
    input  logic        [PvWeightSumW-1:0] weight_sum,
    input  logic        [   PvMomentW-1:0] moment,
    input  logic        [     PvLeadW-1:0] lead,
    input  logic        [        BinW-1:0] index,
    input  logic        [    PvShiftW-1:0] shift,
    input  logic        [      PvSumW-1:0] window_sum,
    input  logic        [    PvCountW-1:0] tracks,
    input  logic        [      PvSumW-1:0] min_sum,
    output logic signed [        PvZW-1:0] vtx_z0,
    output logic        [      PvSumW-1:0] vtx_sum,
    output logic        [    PvCountW-1:0] vtx_tracks,
    output logic                           no_vertex
);

  localparam int unsigned TopBit = PvWeightSumW - 1;
  localparam int unsigned ProductW = PvMomentW + PvNewtonW;
  localparam int unsigned RoundShift = 16;
  localparam int unsigned LowW = PvZW + 1;
  localparam int unsigned WideW = PvQuotientW + 2;
  localparam logic signed [WideW-1:0] ZMax = WideW'((1 << (PvZW - 1)) - 1);
  localparam logic signed [WideW-1:0] ZMin = -WideW'(1 << (PvZW - 1));
  localparam pv_recip_table_t Table = PvRecipTable;

  logic [PvWeightSumW-1:0] norm_q;
  logic [PvRecipW-1:0] recip_q;
  logic [PvCheckW-1:0] check;
  logic [PvNewtonW-1:0] step_q;
  logic [PvRecipW+PvNewtonW-1:0] refined;
  logic [PvNewtonW-1:0] recip_fine;
  logic [ProductW-1:0] product;
  logic [PvQuotientW-1:0] scaled_q;
  logic [PvQuotientW-1:0] quotient_q;
  logic signed [LowW-1:0] low_q;
  logic signed [WideW-1:0] z_wide;

  // Normalize the weight sum so that its top bit is set
  always_ff @(posedge clk) begin
    norm_q <= weight_sum << (PvLeadW'(TopBit) - lead);
  end

  // Look up the reciprocal seed
  always_ff @(posedge clk) begin
    recip_q <= Table[norm_q[TopBit-1-:PvRecipIndexW]];
  end

  // One Newton step, r1 = r0 (2^32 - Dn r0) >> 31
  otf_pvfind_mul #(
      .AW(PvWeightSumW),
      .BW(PvRecipW)
  ) u_check (
      .clk(clk),
      .a  (norm_q),
      .b  (recip_q),
      .p  (check)
  );

  always_ff @(posedge clk) begin
    step_q <= PvNewtonW'(((PvCheckW + 1)'(1) << PvCheckW) - (PvCheckW + 1)'(check) >> 14);
  end

  otf_pvfind_mul #(
      .AW(PvRecipW),
      .BW(PvNewtonW)
  ) u_refine (
      .clk(clk),
      .a  (recip_q),
      .b  (step_q),
      .p  (refined)
  );

  assign recip_fine = PvNewtonW'(refined >> PvRecipW);

  // Quotient M / D, rounded to the nearest LSB
  otf_pvfind_mul #(
      .AW(PvMomentW),
      .BW(PvNewtonW)
  ) u_quotient (
      .clk(clk),
      .a  (moment),
      .b  (recip_fine),
      .p  (product)
  );

  // Shift by 16 + e, then add one and halve, which equals the rounding of the product by 2^(17 + e)
  always_ff @(posedge clk) begin
    scaled_q <= PvQuotientW'(product >> (RoundShift + 32'(lead)));
    quotient_q <= PvQuotientW'((PvQuotientW + 1)'(scaled_q) + 1'b1 >> 1);
    low_q <= LowW'($signed({1'b0, index}) - $signed(LowW'(NUM_BINS / 2))) <<< shift;
  end

  // Place the mean and saturate it, zero fields for an empty window
  assign z_wide = WideW'(low_q) + $signed({2'b00, quotient_q});

  always_ff @(posedge clk) begin
    if (window_sum == '0) begin
      vtx_z0 <= '0;
      vtx_tracks <= '0;
    end else begin
      if (z_wide > ZMax) vtx_z0 <= ZMax[PvZW-1:0];
      else if (z_wide < ZMin) vtx_z0 <= ZMin[PvZW-1:0];
      else vtx_z0 <= z_wide[PvZW-1:0];
      vtx_tracks <= tracks;
    end
    vtx_sum   <= window_sum;
    no_vertex <= (window_sum == '0) || (window_sum < min_sum);
  end

endmodule
