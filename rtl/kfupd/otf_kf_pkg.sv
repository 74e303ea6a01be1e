// Kalman worker formats and constants

// The worker, the seed, the export and their users each take part of this package
// verilator lint_off UNUSEDPARAM
package otf_kf_pkg;
  import otf_pkg::*;

  // Parameters and covariance
  localparam int unsigned KfParBase = 4;
  localparam int unsigned KfMeasW = 2;

  // Latencies seen at the ports
  localparam int unsigned KfLatency = 46;
  localparam int unsigned KfSeedLatency = 2;
  localparam int unsigned KfExportLatency = 23;

  // Internal stage counts, each from the first valid input cycle
  localparam int unsigned KfPredHLat = 15;
  localparam int unsigned KfPredResLat = 19;
  localparam int unsigned KfInnovULat = 2;
  localparam int unsigned KfInnovSLat = 5;
  localparam int unsigned KfInvLat = 12;
  localparam int unsigned KfGainLat = 8;
  localparam int unsigned KfApplyLat = 5;
  localparam int unsigned KfChi2Lat = 9;
  localparam int unsigned KfPullLead = 2;

  // Element widths
  localparam int unsigned KfResW = 27;
  localparam int unsigned KfJacW = 18;
  localparam int unsigned KfUW = 27;
  localparam int unsigned KfSW = 34;
  localparam int unsigned KfVarW = 20;
  localparam int unsigned KfExpW = 6;
  localparam int unsigned KfMantW = 27;
  localparam int unsigned KfGainW = 72;
  localparam int unsigned KfTermW = 40;
  localparam int unsigned KfPullW = 18;
  localparam int unsigned KfShiftW = 8;
  localparam int unsigned KfMdW = 26;
  localparam int unsigned KfSeedW = 18;
  localparam int unsigned KfFracW = 18;
  localparam int unsigned KfFactorW = 12;
  localparam int unsigned KfKapW = 18;
  localparam int unsigned KfDetNarrowW = 46;
  localparam int unsigned KfDetShift = 9;

  // Covariance elements with a parent variance below this bound on their row or column, and the r-z
  // variances, are rounded in the direction that cannot lower a 2 x 2 minor
  localparam int KfDirectedBelow = 256;

  // Extra fraction bits of the z column of U, taken when every element of it fits in KfFineLimit bits
  localparam int unsigned KfFineZ = 6;
  localparam int unsigned KfFineLimit = 36;

  // Updates whose S exceeds V by 2^KfWideRatio take an inverse reduced by 2^-KfInvShrink
  localparam int unsigned KfWideRatio = 15;
  localparam int unsigned KfInvShrink = 15;

  // Physics constants in the integer formats
  localparam int KfKr = 76451;
  localparam int KfKba = 97341;
  localparam int KfG1 = 21845;
  localparam int KfG2 = 9830;
  localparam int KfD1 = 65536;
  localparam int KfD2 = 49152;
  localparam int KfPic = 102944;
  localparam int KfKi = 83443;

  // State update exponent offsets per parameter and measurement
  localparam int KfGainShift[KfParMax][KfMeasW] = '{'{0, 3}, '{1, 4}, '{-3, 0}, '{-2, 1}, '{3, 6}};

  typedef logic signed [KfParW-1:0] kf_par_t;
  typedef logic signed [KfCovW-1:0] kf_cov_t;

  // Packed upper-triangle index of element (i, j)
  function automatic int unsigned kf_tri(int unsigned i, int unsigned j);
    int unsigned lo;
    int unsigned hi;
    lo = (i < j) ? i : j;
    hi = (i < j) ? j : i;
    return lo * KfParMax - (lo * (lo - 1)) / 2 + (hi - lo);
  endfunction

  // Magnitude bits of a two's complement value, as the specification's bitlen
  function automatic int unsigned kf_bitlen(input logic signed [KfGainW-1:0] x);
    logic [KfGainW-1:0] mag;
    int unsigned len;
    mag = x[KfGainW-1] ? ~x : x;
    len = 0;
    for (int unsigned b = 0; b < KfGainW; b++) begin
      if (mag[b]) len = b + 1;
    end
    return len;
  endfunction

  // Clamp to a signed width
  function automatic logic signed [KfGainW-1:0] kf_clamp(input logic signed [KfGainW-1:0] x,
                                                         input int unsigned w);
    logic signed [KfGainW-1:0] hi;
    logic signed [KfGainW-1:0] lo;
    hi = (KfGainW'(1) <<< (w - 1)) - 1;
    lo = -(KfGainW'(1) <<< (w - 1));
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

  // Clamp to a symmetric range
  function automatic logic signed [KfGainW-1:0] kf_ssat(input logic signed [KfGainW-1:0] x,
                                                        input int max);
    if (x > KfGainW'(max)) return KfGainW'(max);
    if (x < -KfGainW'(max)) return -KfGainW'(max);
    return x;
  endfunction

  function automatic logic kf_over(input logic signed [KfGainW-1:0] x, input int unsigned w);
    return kf_clamp(x, w) != x;
  endfunction

  // Round half up by a constant shift of at least one bit
  function automatic logic signed [KfGainW-1:0] kf_rshr(input logic signed [KfGainW-1:0] x,
                                                        input int unsigned n);
    return (x + (KfGainW'(1) <<< (n - 1))) >>> n;
  endfunction

  // Scattering scale of a q/pT bucket, round(2^15 / (b + 0.5))
  function automatic int unsigned kf_bucket_scale(input logic [3:0] bucket);
    return ((1 << 17) + 2 * int'(bucket) + 1) / (4 * int'(bucket) + 2);
  endfunction

  // Round half up by a variable shift of at least one bit
  // The shift comes ahead of the rounding increment, which keeps the carry chain off the shifter. The result
  // equals (x + 2^(n-1)) >> n for every n below KfGainW.
  function automatic logic signed [KfGainW-1:0] kf_rshr_var(input logic signed [KfGainW-1:0] x,
                                                            input int n);
    return ((x >>> (n - 1)) + KfGainW'(1)) >>> 1;
  endfunction

  // Variable shift right, or left for a negative amount
  function automatic logic signed [KfGainW-1:0] kf_shf(input logic signed [KfGainW-1:0] x,
                                                       input int amount);
    return (amount >= 0) ? (x >>> amount) : (x <<< (-amount));
  endfunction

  // Exponent of the narrow mantissa of x
  function automatic logic [KfExpW-1:0] kf_mant_shift(input logic signed [KfGainW-1:0] x);
    int unsigned len;
    len = kf_bitlen(x);
    return (len > KfKapW - 1) ? KfExpW'(len - (KfKapW - 1)) : '0;
  endfunction

  // Exponent of the wide mantissa of x
  function automatic logic [KfExpW-1:0] kf_wide_shift(input logic signed [KfGainW-1:0] x);
    int unsigned len;
    len = kf_bitlen(x);
    return (len > KfUW - 1) ? KfExpW'(len - (KfUW - 1)) : '0;
  endfunction

  // Wide mantissa of x for a given exponent, rounded half up and clamped at the top
  function automatic logic signed [KfUW-1:0] kf_wide_mant(input logic signed [KfGainW-1:0] x,
                                                          input logic [KfExpW-1:0] shift);
    logic signed [KfGainW-1:0] value;
    value = (shift == 0) ? x : kf_rshr_var(x, int'(shift));
    if (value > KfGainW'((1 << (KfUW - 1)) - 1)) value = KfGainW'((1 << (KfUW - 1)) - 1);
    return KfUW'(value);
  endfunction

  // Narrow mantissa of x for a given exponent, rounded half up and clamped at the top
  function automatic logic signed [KfKapW-1:0] kf_mant(input logic signed [KfGainW-1:0] x,
                                                       input logic [KfExpW-1:0] shift);
    logic signed [KfGainW-1:0] value;
    value = (shift == 0) ? x : kf_rshr_var(x, int'(shift));
    if (value > KfGainW'((1 << (KfKapW - 1)) - 1)) value = KfGainW'((1 << (KfKapW - 1)) - 1);
    return KfKapW'(value);
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
