// Chosen window histogram and their sums

module otf_pvfind_pick
  import otf_pkg::*, otf_pvfind_pkg::*;
#(
    parameter  int unsigned NUM_BINS = PvBins,
    localparam int unsigned BinW     = $clog2(NUM_BINS)
) (
    input  logic                       clk,
    input  pv_bin_t [    NUM_BINS-1:0] histogram,
    input  logic    [        BinW-1:0] index,
    input  logic    [   PvWindowW-1:0] window,
    input  logic    [    PvShiftW-1:0] shift,
    output logic    [PvWeightSumW-1:0] weight_sum,
    output logic    [   PvMomentW-1:0] moment,
    output logic    [    PvCountW-1:0] tracks,
    output logic    [     PvLeadW-1:0] lead
);

  localparam int unsigned Span = PvWindowMax - 1;
  localparam int unsigned Padded = NUM_BINS + Span;
  localparam int unsigned SplitBit = 4;
  localparam int unsigned MidW = (1 << SplitBit) + Span;
  localparam int unsigned Groups = (PvWindowMax + 1) / 2;

  pv_bin_t [MidW-1:0] mid;
  pv_bin_t [MidW-1:0] mid_q;
  pv_bin_t [PvWindowMax-1:0] win;
  pv_bin_t [PvWindowMax-1:0] win_q;

  logic [Groups-1:0][PvWeightSumW-1:0] weight_part_q;
  logic [Groups-1:0][PvZTotalW-1:0] zsum_part_q;
  logic [Groups-1:0][PvLeverW-1:0] lever_part_q;
  logic [Groups-1:0][PvCountW-1:0] count_part_q;

  logic [PvWeightSumW-1:0] weight_total_q;
  logic [PvZTotalW-1:0] zsum_total_q;
  logic [PvLeverW-1:0] lever_total_q;
  logic [PvCountW-1:0] count_total_q;

  // Shift the window start down by the upper index bits
  always_comb begin
    pv_bin_t [Padded-1:0] level;
    for (int b = 0; b < Padded; b++) level[b] = (b < NUM_BINS) ? histogram[b] : '0;
    for (int b = BinW - 1; b >= SplitBit; b--) begin
      for (int j = 0; j < (1 << b) + Span; j++) begin
        if (index[b]) level[j] = level[j+(1<<b)];
      end
    end
    mid = level[MidW-1:0];
  end

  always_ff @(posedge clk) begin
    mid_q <= mid;
  end

  // Shift by the lower bits and keep the histogram inside the window
  always_comb begin
    pv_bin_t [MidW-1:0] level;
    level = mid_q;
    for (int b = SplitBit - 1; b >= 0; b--) begin
      for (int j = 0; j < (1 << b) + Span; j++) begin
        if (index[b]) level[j] = level[j+(1<<b)];
      end
    end
    for (int k = 0; k < PvWindowMax; k++) begin
      win[k] = (k < int'(window)) ? level[k] : '0;
    end
  end

  always_ff @(posedge clk) begin
    win_q <= win;
  end

  // Sum the histogram in pairs, with the lever k * W[k] of each bin
  always_ff @(posedge clk) begin
    for (int g = 0; g < Groups; g++) begin
      logic [PvWeightSumW-1:0] weight_sum_part;
      logic [PvZTotalW-1:0] zsum_part;
      logic [PvLeverW-1:0] lever_part;
      logic [PvCountW-1:0] count_part;
      weight_sum_part = '0;
      zsum_part = '0;
      lever_part = '0;
      count_part = '0;
      for (int k = 2 * g; k < 2 * g + 2 && k < PvWindowMax; k++) begin
        weight_sum_part = weight_sum_part + PvWeightSumW'(win_q[k].weight);
        zsum_part = zsum_part + PvZTotalW'(win_q[k].zsum);
        lever_part = lever_part + PvLeverW'(k) * PvLeverW'(win_q[k].weight);
        count_part = count_part + PvCountW'(win_q[k].count);
      end
      weight_part_q[g] <= weight_sum_part;
      zsum_part_q[g]   <= zsum_part;
      lever_part_q[g]  <= lever_part;
      count_part_q[g]  <= count_part;
    end
  end

  always_ff @(posedge clk) begin
    weight_total_q <= weight_part_q[0] + weight_part_q[1] + weight_part_q[2] + weight_part_q[3];
    zsum_total_q   <= zsum_part_q[0] + zsum_part_q[1] + zsum_part_q[2] + zsum_part_q[3];
    lever_total_q  <= lever_part_q[0] + lever_part_q[1] + lever_part_q[2] + lever_part_q[3];
    count_total_q  <= count_part_q[0] + count_part_q[1] + count_part_q[2] + count_part_q[3];
  end

  // Weighted offset from the window's low edge and the leading one of the weight sum
  always_ff @(posedge clk) begin
    moment <= PvMomentW'(zsum_total_q) + (PvMomentW'(lever_total_q) << shift);
    weight_sum <= weight_total_q;
    tracks <= PvCountW'(count_total_q);
    lead <= '0;
    for (int e = 0; e < PvWeightSumW; e++) begin
      if (weight_total_q[e]) lead <= PvLeadW'(e);
    end
  end

endmodule
