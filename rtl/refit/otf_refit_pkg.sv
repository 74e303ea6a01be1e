// Refit stage constants and functions

package otf_refit_pkg;
  import otf_pkg::*;

  // Ranking of one failing track, one layer per cycle
  localparam int unsigned RefitLayerCycles = NumLayers;
  localparam int unsigned RefitRankLatency = 40;

  // Queue of failing tracks, the track being ranked included
  localparam int unsigned RefitQueue = 16;
  localparam int unsigned RefitWaitMax = RefitLayerCycles * (RefitQueue - 1) - 1;
  localparam int unsigned RefitHoldMax = RefitLayerCycles + 1;

  // Longest decision time that the scheduler's retirement bound allows for, with the hold-off of the
  // failing track and of the track ahead of it in the scheduler's output FIFO
  localparam int unsigned RefitLatency = RefitRankLatency + RefitWaitMax + 2 * RefitHoldMax;

  // Forwarded tracks and releases waiting for the command port
  localparam int unsigned RefitSlots = 64;
  localparam int unsigned RefitReleases = 32;
  localparam int unsigned RefitReleaseW = $clog2(RefitReleases);

  // Helix constants of the Kalman formats
  localparam int unsigned RefitKr = 76451;
  localparam int unsigned RefitKba = 97341;
  localparam int unsigned RefitG1 = 21845;
  localparam int unsigned RefitG2 = 9830;
  localparam int unsigned RefitD1 = 65536;
  localparam int unsigned RefitD2 = 49152;
  localparam int unsigned RefitKi = 83443;

  // Widths of the ranking
  localparam int unsigned RefitRW = RadiusW + 1;
  localparam int unsigned RefitJacW = 18;
  localparam int unsigned RefitResW = KfParW;
  localparam int unsigned RefitVarW = HitVarW + 1;
  localparam int unsigned RefitRvarW = 35;
  localparam int unsigned RefitScoreW = 24;
  localparam int unsigned RefitTotalW = RefitScoreW + 1;
  localparam int unsigned RefitRecipW = 17;
  localparam int unsigned RefitLeverW = 20;

  // Fields of a failing track that the ranking reads
  typedef struct packed {
    logic [WorkerIdW-1:0] lane;
    logic [EntryIdW-1:0] entry;
    logic bank;
    logic signed [KfParW-1:0] p0;
    logic signed [KfParW-1:0] p1;
    logic signed [KfParW-1:0] p2;
    logic signed [KfParW-1:0] p3;
    logic signed [KfParW-1:0] p4;
    logic signed [KfCovW-1:0] cov00;
    logic signed [KfCovW-1:0] cov01;
    logic signed [KfCovW-1:0] cov11;
    logic signed [KfCovW-1:0] cov04;
    logic signed [KfCovW-1:0] cov14;
    logic signed [KfCovW-1:0] cov44;
    logic signed [KfCovW-1:0] cov22;
    logic signed [KfCovW-1:0] cov23;
    logic signed [KfCovW-1:0] cov33;
    gpos_t [NumLayers-1:0] hit_pos;
  } refit_rank_t;

  // Shifts of the two views from the residual and variance LSBs
  localparam int unsigned RefitShiftPhi = 44;
  localparam int unsigned RefitShiftZ = 50;

  // Magnitude bits of an unsigned value
  function automatic int unsigned refit_bitlen(input logic [63:0] x);
    int unsigned len;
    len = 0;
    for (int unsigned b = 0; b < 64; b++) begin
      if (x[b]) len = b + 1;
    end
    return len;
  endfunction

  // Clamp a signed value to a narrower signed width
  function automatic logic signed [63:0] refit_clamp(input logic signed [63:0] x,
                                                     input int unsigned w);
    logic signed [63:0] hi;
    logic signed [63:0] lo;
    hi = (64'sd1 <<< (w - 1)) - 1;
    lo = -(64'sd1 <<< (w - 1));
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

  // Packed upper-triangle index of a covariance element
  function automatic int unsigned refit_tri(int unsigned i, int unsigned j);
    int unsigned lo;
    int unsigned hi;
    lo = (i < j) ? i : j;
    hi = (i < j) ? j : i;
    return lo * KfParMax - (lo * (lo - 1)) / 2 + (hi - lo);
  endfunction

endpackage
