// Kalman state and covariance update

module otf_kf_apply
  import otf_pkg::*;
  import otf_kf_pkg::*;
#(
    parameter int unsigned NP = KfParBase
) (
    input  logic                       clk,
    input  logic signed [  KfKapW-1:0] kap       [NP][KfMeasW],
    input  logic        [  KfExpW-1:0] f         [NP][KfMeasW],
    input  logic signed [    KfUW-1:0] wide      [NP][KfMeasW],
    input  logic        [  KfExpW-1:0] fw        [NP][KfMeasW],
    input  logic signed [  KfKapW-1:0] um        [NP][KfMeasW],
    input  logic        [  KfExpW-1:0] gu        [NP][KfMeasW],
    input  logic        [  KfExpW-1:0] n,
    input  logic signed [  KfExpW-1:0] e0,
    input  logic signed [  KfExpW-1:0] e1,
    input  logic signed [  KfExpW-1:0] e1_res,
    input  logic                       wide_ratio,
    input  logic signed [  KfResW-1:0] rp,
    input  logic signed [  KfResW-1:0] rz,
    input  kf_par_t     [KfParMax-1:0] par,
    input  kf_cov_t     [KfCovMax-1:0] cov,
    output kf_par_t     [KfParMax-1:0] par_out,
    output kf_cov_t     [KfCovMax-1:0] cov_out,
    output logic                       sat,
    output logic                       sat_rz,
    output logic                       cross_cov
);

  localparam int unsigned PW = KfKapW + KfResW + 1;
  localparam int unsigned NumCov = NP * (NP + 1) / 2;
  localparam int unsigned NumTerms = KfMeasW * (NP + NumCov);

  // Place a product with its rounding shift, or shift it left, and saturate to the term width, in two stages
  // A directed term is rounded toward minus infinity instead, with a flag of nonzero dropped bits. The first
  // stage shifts right by one bit less than the exponent, which leaves the rounding to an increment in the
  // second, or shifts left and marks an overflow.
  typedef struct packed {
    logic dropped;
    logic over;
    logic right;
    logic down;
    logic signed [PW-1:0] value;
  } placed_t;

  function automatic placed_t place_shift(input logic signed [PW-1:0] p,
                                          input logic signed [KfShiftW-1:0] sh, input logic down);
    placed_t placed;
    logic [KfGainW-1:0] low;
    int unsigned left;
    placed = '0;
    placed.down = down;
    if (sh >= 1) begin
      placed.right = 1'b1;
      placed.value = PW'(KfGainW'(p) >>> (int'(sh) - 1));
      low = ~({KfGainW{1'b1}} << int'(sh));
      placed.dropped = down && (|(KfGainW'(p) & low));
    end else begin
      left = unsigned'(-int'(sh));
      if (p != 0 && kf_bitlen(KfGainW'(p)) + left > KfTermW - 1) begin
        placed.over  = 1'b1;
        placed.value = p[PW-1] ? -(PW'(1) <<< (KfTermW - 1)) : (PW'(1) <<< (KfTermW - 1));
      end else begin
        placed.value = PW'(KfGainW'(p) <<< left);
      end
    end
    return placed;
  endfunction

  function automatic logic [KfTermW+1:0] place_round(input placed_t placed);
    logic signed [KfGainW-1:0] value;
    logic over;
    value = KfGainW'($signed(placed.value));
    if (placed.right) begin
      value = placed.down ? (value >>> 1) : ((value + KfGainW'(1)) >>> 1);
    end
    over = placed.over || kf_over(value, KfTermW);
    return {placed.dropped, over, KfTermW'(kf_clamp(value, KfTermW))};
  endfunction

  // Elements of the r-z block, which the prior regime takes from the identities
  function automatic logic rz_block(input int i, input int j);
    return (i == 2 || i == 3) && (j == 2 || j == 3);
  endfunction

  // Covariance between an r-phi and an r-z parameter
  function automatic logic cross_block(input int i, input int j);
    return (i == 2 || i == 3) != (j == 2 || j == 3);
  endfunction

  // Exponents of every term
  logic signed [KfShiftW-1:0] sh_state_c[NP][KfMeasW];
  logic signed [KfShiftW-1:0] sh_cov_c[NP][NP][KfMeasW];
  logic signed [KfShiftW-1:0] sh_state_d2[NP][KfMeasW];
  logic signed [KfShiftW-1:0] sh_cov_d2[NP][NP][KfMeasW];
  logic signed [KfResW-1:0] res[KfMeasW];

  assign res[0] = rp;
  assign res[1] = rz;

  for (genvar i = 0; i < NP; i++) begin : g_shift
    for (genvar k = 0; k < KfMeasW; k++) begin : g_meas
      assign sh_state_c[i][k] = KfShiftW'(int'(n) + ((k == 0) ? int'(e0) : int'(e1_res)) - int'(f[i][k])
          + KfGainShift[i][k]);

      otf_delay #(
          .W(KfShiftW),
          .N(2)
      ) u_sh_d (
          .clk(clk),
          .d  (sh_state_c[i][k]),
          .q  (sh_state_d2[i][k])
      );

      for (genvar j = i; j < NP; j++) begin : g_col
        assign sh_cov_c[i][j][k] = KfShiftW'(int'(n) + ((k == 0) ? int'(e0) : int'(e1)) - int'(fw[i][k])
            - int'(gu[j][k]) - 1);

        otf_delay #(
            .W(KfShiftW),
            .N(2)
        ) u_sh_cov_d (
            .clk(clk),
            .d  (sh_cov_c[i][j][k]),
            .q  (sh_cov_d2[i][j][k])
        );
      end
    end
  end

  // Elements whose parent has a variance below KfDirectedBelow on their row or column, the r-z variances and
  // every element of a wide-ratio update are rounded in the direction that cannot lower a 2 x 2 minor: up on
  // the diagonal, toward zero elsewhere
  logic directed_c [NP][NP];
  logic directed_d2[NP][NP];

  for (genvar i = 0; i < NP; i++) begin : g_directed
    for (genvar j = i; j < NP; j++) begin : g_col
      assign directed_c[i][j] = ($signed(
          cov[kf_tri(i, i)]
      ) < KfCovW'(KfDirectedBelow)) || ($signed(
          cov[kf_tri(j, j)]
      ) < KfCovW'(KfDirectedBelow)) || (i == j && rz_block(
          i, j
      )) || wide_ratio;

      otf_delay #(
          .W(1),
          .N(2)
      ) u_directed_d (
          .clk(clk),
          .d  (directed_c[i][j]),
          .q  (directed_d2[i][j])
      );
    end
  end

  // Multiply the gain by the residuals, and the wide gain by the narrow U
  logic signed [PW-1:0] state_p[NP][KfMeasW];
  logic signed [PW-1:0] cov_p[NP][NP][KfMeasW];

  for (genvar i = 0; i < NP; i++) begin : g_par
    for (genvar k = 0; k < KfMeasW; k++) begin : g_meas
      otf_kf_mul #(
          .AW(KfResW),
          .BW(KfKapW),
          .CW(2)
      ) u_state (
          .clk(clk),
          .a  (res[k]),
          .b  (kap[i][k]),
          .c  (2'sd0),
          .p  (state_p[i][k])
      );

      for (genvar j = i; j < NP; j++) begin : g_col
        otf_kf_mul #(
            .AW(KfUW),
            .BW(KfKapW),
            .CW(2)
        ) u_cov (
            .clk(clk),
            .a  (wide[i][k]),
            .b  (um[j][k]),
            .c  (2'sd0),
            .p  (cov_p[i][j][k])
        );
      end
    end
  end

  // Shift the terms, the covariance terms rounded down where directed
  // The placement is built per element here rather than in a procedural loop, because the bit searches for
  // every term exceed the front end's unroll limit inside one loop.
  placed_t state_shifted[NP][KfMeasW];
  placed_t cov_shifted[NP][NP][KfMeasW];
  logic cov_directed_d3[NP][NP];

  for (genvar i = 0; i < NP; i++) begin : g_place
    for (genvar k = 0; k < KfMeasW; k++) begin : g_meas
      always_ff @(posedge clk) begin
        state_shifted[i][k] <= place_shift(state_p[i][k], sh_state_d2[i][k], 1'b0);
      end
    end

    for (genvar j = i; j < NP; j++) begin : g_col
      for (genvar k = 0; k < KfMeasW; k++) begin : g_meas
        always_ff @(posedge clk) begin
          cov_shifted[i][j][k] <=
              place_shift(cov_p[i][j][k], sh_cov_d2[i][j][k], directed_d2[i][j]);
        end
      end

      always_ff @(posedge clk) begin
        cov_directed_d3[i][j] <= directed_d2[i][j];
      end
    end
  end

  // Round every term in its destination format
  logic [KfTermW+1:0] state_placed[NP][KfMeasW];
  logic [KfTermW+1:0] cov_placed[NP][NP][KfMeasW];

  for (genvar i = 0; i < NP; i++) begin : g_round
    for (genvar k = 0; k < KfMeasW; k++) begin : g_meas
      assign state_placed[i][k] = place_round(state_shifted[i][k]);
    end

    for (genvar j = i; j < NP; j++) begin : g_col
      for (genvar k = 0; k < KfMeasW; k++) begin : g_meas
        assign cov_placed[i][j][k] = place_round(cov_shifted[i][j][k]);
      end
    end
  end

  logic signed [KfTermW-1:0] state_t[NP][KfMeasW];
  logic signed [KfTermW-1:0] cov_t[NP][NP][KfMeasW];
  logic cov_drop[NP][NP][KfMeasW];
  logic cov_directed[NP][NP];
  logic [NumTerms-1:0] term_over;
  logic [NumTerms-1:0] term_rz;

  always_ff @(posedge clk) begin
    int unsigned t;
    t = 0;
    for (int i = 0; i < NP; i++) begin
      for (int k = 0; k < KfMeasW; k++) begin
        state_t[i][k] <= state_placed[i][k][KfTermW-1:0];
        term_over[t]  <= state_placed[i][k][KfTermW];
        term_rz[t]    <= 1'b0;
        t++;
        for (int j = i; j < NP; j++) begin
          cov_t[i][j][k]     <= cov_placed[i][j][k][KfTermW-1:0];
          cov_drop[i][j][k]  <= cov_placed[i][j][k][KfTermW+1];
          term_over[t]       <= cov_placed[i][j][k][KfTermW];
          cov_directed[i][j] <= cov_directed_d3[i][j];
          term_rz[t]         <= rz_block(i, j);
          t++;
        end
      end
    end
  end

  // Add the terms to the parent and saturate
  kf_par_t [KfParMax-1:0] par_d4;
  kf_cov_t [KfCovMax-1:0] cov_d4;

  otf_delay #(
      .W($bits(par) + $bits(cov)),
      .N(4)
  ) u_state_d (
      .clk(clk),
      .d  ({par, cov}),
      .q  ({par_d4, cov_d4})
  );

  // A rounded-down term leaves a variance at or above its exact value. A covariance keeps that sum when it
  // is at most 0, takes the sum with its dropped terms rounded up when that is at least 0, and 0 otherwise
  always_ff @(posedge clk) begin
    logic signed [KfGainW-1:0] sum;
    logic signed [KfGainW-1:0] sum_up;
    logic over;
    logic over_rz;
    logic elem_over;
    logic any_cross;
    over = |(term_over & ~term_rz);
    any_cross = 1'b0;
    over_rz = |(term_over & term_rz);
    par_out <= '0;
    cov_out <= '0;
    for (int i = 0; i < NP; i++) begin
      sum  = KfGainW'(par_d4[i]) + KfGainW'(state_t[i][0]) + KfGainW'(state_t[i][1]);
      over = over || kf_over(sum, KfParW);
      par_out[i] <= KfParW'(kf_clamp(sum, KfParW));
      for (int j = i; j < NP; j++) begin
        sum = KfGainW'(cov_d4[kf_tri(i, j)]) - KfGainW'(cov_t[i][j][0]) - KfGainW'(cov_t[i][j][1]);
        sum_up = sum - KfGainW'({1'b0, cov_drop[i][j][0]}) - KfGainW'({1'b0, cov_drop[i][j][1]});
        if (i != j && sum > 0 && cov_directed[i][j]) sum = sum_up[KfGainW-1] ? '0 : sum_up;
        if (cross_block(i, j) && sum != '0) any_cross = 1'b1;
        elem_over = kf_over(sum, KfCovW);
        sum = kf_clamp(sum, KfCovW);
        if (i == j && sum < 1) begin
          elem_over = 1'b1;
          sum = 1;
        end
        if (rz_block(i, j)) over_rz = over_rz || elem_over;
        else over = over || elem_over;
        cov_out[kf_tri(i, j)] <= KfCovW'(sum);
      end
    end
    sat <= over;
    sat_rz <= over_rz;
    cross_cov <= any_cross;
  end

endmodule
