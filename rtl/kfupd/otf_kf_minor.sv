// Kalman r-z block in the prior regime

module otf_kf_minor
  import otf_pkg::*;
  import otf_kf_pkg::*;
#(
    parameter int unsigned NP = KfParBase,
    parameter int unsigned VarLat = 9,
    parameter int unsigned LenLat = 15,
    parameter int unsigned ULat = 17,
    parameter int unsigned SLat = 20,
    parameter int unsigned InvLat = 32,
    parameter int unsigned OutLat = 41
) (
    input  logic                           clk,
    input  kf_cov_t     [    KfCovMax-1:0] cov,
    input  logic        [KfMinorMantW-1:0] minor_mant,
    input  logic        [ KfMinorExpW-1:0] minor_exp,
    input  logic        [      KfVarW-1:0] v1,
    input  logic signed [      KfJacW-1:0] lever_z,
    input  logic signed [      KfJacW-1:0] h1,
    input  logic signed [        KfUW-1:0] u00,
    input  logic signed [        KfSW-1:0] s00,
    input  logic signed [     KfMantW-1:0] inv11,
    input  logic        [      KfExpW-1:0] n,
    input  logic signed [      KfExpW-1:0] e1,
    output logic                           prior,
    output logic                           prior_res,
    output kf_cov_t                        p22_out,
    output kf_cov_t                        p23_out,
    output kf_cov_t                        p33_out,
    output logic        [KfMinorMantW-1:0] minor_mant_out,
    output logic        [ KfMinorExpW-1:0] minor_exp_out,
    output logic                           sat
);

  localparam int unsigned GW = KfGainW;
  localparam int unsigned KW = KfKapW;
  localparam int unsigned MW = KfMinorMantW;
  localparam int unsigned EW = KfMinorExpW;
  localparam int unsigned ProdW = KfCovW + KW + 1;
  // A carried minor below 2^54 keeps every numerator term within the wide format
  localparam int unsigned MinorExpMax = 36;
  localparam int unsigned StMinor = 5;
  localparam int unsigned StHq = LenLat + 3;
  localparam int unsigned StSquare = ULat + 4;
  localparam int unsigned StY = SLat + 4;
  localparam int unsigned StRest = StY + 3;
  localparam int unsigned StVeff = StRest + 3;
  localparam int unsigned StVq = StVeff + 1;
  localparam int unsigned StPv = StVq + 2;
  localparam int unsigned StLd = LenLat + 2;
  localparam int unsigned StLdNorm = LenLat + 3;
  localparam int unsigned StL2d = StLdNorm + 2;
  localparam int unsigned StTerms = StPv + 1;
  localparam int unsigned StNorm = StTerms + 2;
  localparam int unsigned StQ = (StNorm >= InvLat) ? StNorm + 1 : InvLat + 1;
  localparam int unsigned StOut = StQ + 3;

  if (StSquare > StY || StHq > StRest || VarLat > StRest || StL2d > StPv || StVq <= StMinor
      || StOut > OutLat) begin : g_plan_check
    $error("otf_kf_minor: stage plan does not fit the worker");
  end

  typedef logic signed [GW-1:0] wide_t;

  // Round half up to the right, or shift left
  function automatic wide_t place(input wide_t x, input int amount);
    if (amount >= 1) return kf_rshr_var(x, amount);
    return x <<< (-amount);
  endfunction

  // Shift right rounding up, or toward zero
  function automatic wide_t shift_round(input wide_t x, input int amount, input logic up);
    wide_t bias;
    bias = (up || x < 0) ? (GW'(1) <<< amount) - 1 : '0;
    return (x + bias) >>> amount;
  endfunction

  // Shift right rounding up, or shift left
  function automatic wide_t shift_up(input wide_t x, input int amount);
    if (amount >= 1) return shift_round(x, amount, 1'b1);
    return x <<< (-amount);
  endfunction

  // Place a product and clamp it to a state word, with the clamp in the top bit
  function automatic logic [KfCovW:0] place_word(input wide_t x, input int amount, input logic up);
    wide_t value;
    logic  over;
    over = 1'b0;
    if (amount >= 1) begin
      value = shift_round(x, amount, up);
    end else if (x != 0 && int'(kf_bitlen(x)) - amount > int'(KfCovW) - 1) begin
      over  = 1'b1;
      value = x[GW-1] ? -(GW'(1) <<< (KfCovW - 1)) : (GW'(1) <<< (KfCovW - 1));
    end else begin
      value = x <<< (-amount);
    end
    over = over || kf_over(value, KfCovW);
    return {over, KfCovW'(kf_clamp(value, KfCovW))};
  endfunction

  // Check the regime and take the narrow words of the minor from the covariance
  logic cross_zero;
  kf_cov_t p22_q1;
  kf_cov_t p23_q1;
  logic signed [KW-1:0] p33_mant_q1;
  logic signed [KW-1:0] p23_mant_q1;
  logic [KfExpW-1:0] p33_shift_q1;
  logic [KfExpW-1:0] p23_shift_q1;
  logic field_zero_q1;
  logic [MW-1:0] field_mant_q1;
  logic [EW-1:0] field_exp_q1;
  logic exp_flag_q1;

  always_comb begin
    cross_zero = 1'b1;
    for (int i = 0; i < NP; i++) begin
      for (int j = 2; j < 4; j++) begin
        if (i != 2 && i != 3 && cov[kf_tri(i, j)] != '0) cross_zero = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [KfExpW-1:0] shift;
    prior  <= cross_zero && (minor_mant != '0 || cov[kf_tri(2, 3)] == '0);
    p22_q1 <= cov[kf_tri(2, 2)];
    p23_q1 <= cov[kf_tri(2, 3)];
    shift = kf_mant_shift(GW'($signed(cov[kf_tri(3, 3)])));
    p33_mant_q1  <= kf_mant(GW'($signed(cov[kf_tri(3, 3)])), shift);
    p33_shift_q1 <= shift;
    shift = kf_mant_shift(GW'($signed(cov[kf_tri(2, 3)])));
    p23_mant_q1   <= kf_mant(GW'($signed(cov[kf_tri(2, 3)])), shift);
    p23_shift_q1  <= shift;
    field_zero_q1 <= minor_mant == '0;
    field_mant_q1 <= minor_mant;
    field_exp_q1  <= (minor_exp > EW'(MinorExpMax)) ? EW'(MinorExpMax) : minor_exp;
    exp_flag_q1   <= minor_mant != '0 && minor_exp > EW'(MinorExpMax);
  end

  // Form the minor from the words when the state carries none
  logic signed [ProdW-1:0] diag_p;
  logic signed [ProdW-1:0] off_p;
  logic [KfExpW-1:0] p33_shift_d3;
  logic [KfExpW-1:0] p23_shift_d3;
  logic field_zero_d3;
  logic [MW-1:0] field_mant_d3;
  logic [EW-1:0] field_exp_d3;
  logic field_zero_q4;
  logic [MW-1:0] field_mant_q4;
  logic [EW-1:0] field_exp_q4;
  wide_t words_q4;

  otf_kf_mul #(
      .AW(KfCovW),
      .BW(KW),
      .CW(2)
  ) u_words_diag (
      .clk(clk),
      .a  (p22_q1),
      .b  (p33_mant_q1),
      .c  (2'sd0),
      .p  (diag_p)
  );

  otf_kf_mul #(
      .AW(KfCovW),
      .BW(KW),
      .CW(2)
  ) u_words_off (
      .clk(clk),
      .a  (p23_q1),
      .b  (p23_mant_q1),
      .c  (2'sd0),
      .p  (off_p)
  );

  otf_delay #(
      .W(2 * KfExpW + 1 + MW + EW),
      .N(2)
  ) u_field_d (
      .clk(clk),
      .d  ({p33_shift_q1, p23_shift_q1, field_zero_q1, field_mant_q1, field_exp_q1}),
      .q  ({p33_shift_d3, p23_shift_d3, field_zero_d3, field_mant_d3, field_exp_d3})
  );

  always_ff @(posedge clk) begin
    wide_t value;
    value = (GW'(diag_p) <<< p33_shift_d3) - (GW'(off_p) <<< p23_shift_d3);
    words_q4 <= (value < 0) ? '0 : value;
    field_zero_q4 <= field_zero_d3;
    field_mant_q4 <= field_mant_d3;
    field_exp_q4 <= field_exp_d3;
  end

  // Pick the minor from the field or from the words
  logic [MW-1:0] dm_q5;
  logic [EW-1:0] de_q5;

  always_ff @(posedge clk) begin
    int unsigned len;
    len = kf_bitlen(words_q4);
    if (!field_zero_q4) begin
      dm_q5 <= field_mant_q4;
      de_q5 <= field_exp_q4;
    end else if (len > MW) begin
      dm_q5 <= MW'(words_q4 >>> (len - MW));
      de_q5 <= EW'(len - MW);
    end else begin
      dm_q5 <= MW'(words_q4);
      de_q5 <= '0;
    end
  end

  // Square H1
  logic signed [2*KfJacW:0] h1sq_p;
  logic signed [KW-1:0] hq_q;
  logic [KfExpW-1:0] gh_q;

  otf_kf_mul #(
      .AW(KfJacW),
      .BW(KfJacW),
      .CW(2)
  ) u_h1sq (
      .clk(clk),
      .a  (h1),
      .b  (h1),
      .c  (2'sd0),
      .p  (h1sq_p)
  );

  always_ff @(posedge clk) begin
    logic [KfExpW-1:0] shift;
    shift = kf_mant_shift(GW'(h1sq_p));
    hq_q <= kf_mant(GW'(h1sq_p), shift);
    gh_q <= shift;
  end

  // Square U[0][0] against its own mantissa
  logic signed [KfUW-1:0] u00_q;
  logic signed [KW-1:0] uq_q;
  logic [KfExpW-1:0] gu_q;
  logic signed [KfUW+KW:0] square_p;
  logic [KfExpW-1:0] gu_d;
  logic signed [KfCovW-1:0] square_q;
  logic [KfExpW-1:0] gs_q;
  logic [KfExpW-1:0] gu_sq;

  always_ff @(posedge clk) begin
    logic [KfExpW-1:0] shift;
    shift = kf_mant_shift(GW'(u00));
    u00_q <= u00;
    uq_q  <= kf_mant(GW'(u00), shift);
    gu_q  <= shift;
  end

  otf_kf_mul #(
      .AW(KfUW),
      .BW(KW),
      .CW(2)
  ) u_square (
      .clk(clk),
      .a  (u00_q),
      .b  (uq_q),
      .c  (2'sd0),
      .p  (square_p)
  );

  otf_delay #(
      .W(KfExpW),
      .N(2)
  ) u_gu_d (
      .clk(clk),
      .d  (gu_q),
      .q  (gu_d)
  );

  always_ff @(posedge clk) begin
    int unsigned len;
    len = kf_bitlen(GW'(square_p));
    gs_q <= (len > KfCovW - 1) ? KfExpW'(len - (KfCovW - 1)) : '0;
    square_q <= KfCovW'((len > KfCovW - 1) ? (GW'(square_p) >>> (len - (KfCovW - 1))) :
        GW'(square_p));
    gu_sq <= gu_d;
  end

  // Look up the reciprocal of S00
  // The seed is taken without a Newton step. Its error of 2^-15 moves V by at most 2^-15 H1^2 P(0, 0).
  logic [KfFracW-1:0] s00_frac_q;
  logic signed [KfShiftW-1:0] s00_size_q;
  logic signed [KfSeedW-1:0] s00_y;
  logic signed [KfShiftW-1:0] s00_size_y;
  logic signed [KfCovW-1:0] square_y;
  logic [KfExpW-1:0] gs_y;
  logic [KfExpW-1:0] gu_y;

  always_ff @(posedge clk) begin
    int size;
    size = int'(kf_bitlen(GW'(s00))) - int'(KfMdW);
    s00_size_q <= KfShiftW'(size);
    s00_frac_q <= KfFracW'(kf_shf(GW'(s00), size + KfMdW - 1 - KfFracW));
  end

  otf_kf_recip u_s00_recip (
      .clk (clk),
      .frac(s00_frac_q),
      .y   (s00_y)
  );

  otf_delay #(
      .W(KfShiftW),
      .N(StY - SLat - 1)
  ) u_size_d (
      .clk(clk),
      .d  (s00_size_q),
      .q  (s00_size_y)
  );

  otf_delay #(
      .W(KfCovW + 2 * KfExpW),
      .N(StY - StSquare)
  ) u_square_d (
      .clk(clk),
      .d  ({square_q, gs_q, gu_sq}),
      .q  ({square_y, gs_y, gu_y})
  );

  // Take U00^2 / S00 from P(0, 0)
  logic signed [KfCovW+KfSeedW:0] taken_p;
  logic signed [KfShiftW-1:0] taken_shift_q;
  logic signed [KfShiftW-1:0] taken_shift_d;
  kf_cov_t p00_rest;
  logic signed [KfCovW-1:0] rest_q;

  otf_kf_mul #(
      .AW(KfCovW),
      .BW(KfSeedW),
      .CW(2)
  ) u_taken (
      .clk(clk),
      .a  (square_y),
      .b  (s00_y),
      .c  (2'sd0),
      .p  (taken_p)
  );

  always_ff @(posedge clk) begin
    taken_shift_q <= KfShiftW'(37 + int'(s00_size_y) - int'(gs_y) - int'(gu_y));
  end

  otf_delay #(
      .W(KfShiftW),
      .N(1)
  ) u_taken_shift_d (
      .clk(clk),
      .d  (taken_shift_q),
      .q  (taken_shift_d)
  );

  otf_delay #(
      .W(KfCovW),
      .N(StRest - 1)
  ) u_p00_d (
      .clk(clk),
      .d  (cov[kf_tri(0, 0)]),
      .q  (p00_rest)
  );

  always_ff @(posedge clk) begin
    wide_t value;
    value = GW'($signed(p00_rest)) - place(GW'(taken_p), int'(taken_shift_d));
    rest_q <= (value < 0) ? '0 : KfCovW'(value);
  end

  // Add H1^2 times the rest to V1
  logic signed [KW-1:0] hq_rest;
  logic [KfExpW-1:0] gh_rest;
  logic signed [ProdW-1:0] cond_p;
  logic [KfExpW-1:0] gh_cond;
  logic [KfVarW-1:0] v1_cond;
  wide_t veff_q;
  logic signed [KW-1:0] vq_q;
  logic [KfExpW-1:0] gv_q;

  otf_delay #(
      .W(KW + KfExpW),
      .N(StRest - StHq)
  ) u_hq_d (
      .clk(clk),
      .d  ({hq_q, gh_q}),
      .q  ({hq_rest, gh_rest})
  );

  otf_kf_mul #(
      .AW(KfCovW),
      .BW(KW),
      .CW(2)
  ) u_cond (
      .clk(clk),
      .a  (rest_q),
      .b  (hq_rest),
      .c  (2'sd0),
      .p  (cond_p)
  );

  otf_delay #(
      .W(KfExpW),
      .N(2)
  ) u_gh_d (
      .clk(clk),
      .d  (gh_rest),
      .q  (gh_cond)
  );

  otf_delay #(
      .W(KfVarW),
      .N(StRest + 2 - VarLat)
  ) u_v1_d (
      .clk(clk),
      .d  (v1),
      .q  (v1_cond)
  );

  always_ff @(posedge clk) begin
    veff_q <= GW'(v1_cond) + kf_rshr_var(GW'(cond_p), 40 - int'(gh_cond));
  end

  // Round the conditioned variance
  kf_cov_t [2:0] words_vq;
  logic [MW-1:0] dm_vq;
  logic [EW-1:0] de_vq;

  otf_delay #(
      .W(3 * KfCovW),
      .N(StVq)
  ) u_words_d (
      .clk(clk),
      .d  ({cov[kf_tri(2, 2)], cov[kf_tri(2, 3)], cov[kf_tri(3, 3)]}),
      .q  (words_vq)
  );

  otf_delay #(
      .W(MW + EW),
      .N(StVq - StMinor)
  ) u_minor_vq_d (
      .clk(clk),
      .d  ({dm_q5, de_q5}),
      .q  ({dm_vq, de_vq})
  );

  always_ff @(posedge clk) begin
    logic [KfExpW-1:0] shift;
    shift = kf_mant_shift(veff_q);
    vq_q <= kf_mant(veff_q, shift);
    gv_q <= shift;
  end

  // Multiply the words and the minor by V
  logic signed [KfCovW-1:0] pv_a[4];
  logic signed [ProdW-1:0] pv_p[4];
  logic [MW-1:0] dm_pv;
  logic [EW-1:0] de_pv;
  logic [KfExpW-1:0] gv_pv;

  assign pv_a[0] = words_vq[2];
  assign pv_a[1] = words_vq[1];
  assign pv_a[2] = words_vq[0];
  assign pv_a[3] = KfCovW'(dm_vq);

  for (genvar m = 0; m < 4; m++) begin : g_pv
    otf_kf_mul #(
        .AW(KfCovW),
        .BW(KW),
        .CW(2)
    ) u_pv (
        .clk(clk),
        .a  (pv_a[m]),
        .b  (vq_q),
        .c  (2'sd0),
        .p  (pv_p[m])
    );
  end

  otf_delay #(
      .W(MW + EW + KfExpW),
      .N(2)
  ) u_minor_pv_d (
      .clk(clk),
      .d  ({dm_vq, de_vq, gv_q}),
      .q  ({dm_pv, de_pv, gv_pv})
  );

  // Normalise D V for the new minor
  logic signed [KfCovW-1:0] dv_mant_q;
  logic [KfExpW-1:0] dv_shift_q;
  logic [KfExpW:0] dv_exp_q;

  always_ff @(posedge clk) begin
    int unsigned len;
    len = kf_bitlen(GW'(pv_p[3]));
    dv_shift_q <= (len > KfCovW - 1) ? KfExpW'(len - (KfCovW - 1)) : '0;
    dv_mant_q <= KfCovW'((len > KfCovW - 1) ? (GW'(pv_p[3]) >>> (len - (KfCovW - 1))) : GW'(pv_p[3]));
    dv_exp_q <= (KfExpW + 1)'(de_pv) + (KfExpW + 1)'(gv_pv);
  end

  // Multiply the minor by the lever twice, rounding L D away from zero in between
  logic [MW-1:0] dm_ld;
  logic signed [ProdW-1:0] ld_p;
  logic signed [KfCovW-1:0] ld_mant_q;
  logic [KfExpW-1:0] ld_shift_q;
  logic signed [KfJacW-1:0] lever_d;
  logic signed [ProdW-1:0] l2d_p;

  otf_delay #(
      .W(MW),
      .N(LenLat - StMinor)
  ) u_minor_ld_d (
      .clk(clk),
      .d  (dm_q5),
      .q  (dm_ld)
  );

  otf_kf_mul #(
      .AW(KfCovW),
      .BW(KfJacW),
      .CW(2)
  ) u_ld (
      .clk(clk),
      .a  (KfCovW'(dm_ld)),
      .b  (lever_z),
      .c  (2'sd0),
      .p  (ld_p)
  );

  always_ff @(posedge clk) begin
    int unsigned len;
    int unsigned shift;
    wide_t value;
    len = kf_bitlen(GW'(ld_p));
    shift = (len > KfCovW - 1) ? len - (KfCovW - 1) : 0;
    value = (shift == 0 || ld_p < 0) ? (GW'(ld_p) >>> shift) :
        shift_round(GW'(ld_p), int'(shift), 1'b1);
    if (value > GW'((1 << (KfCovW - 1)) - 1)) begin
      value = value >>> 1;
      shift = shift + 1;
    end
    ld_mant_q  <= KfCovW'(value);
    ld_shift_q <= KfExpW'(shift);
  end

  otf_delay #(
      .W(KfJacW),
      .N(StLdNorm - LenLat)
  ) u_lever_d (
      .clk(clk),
      .d  (lever_z),
      .q  (lever_d)
  );

  otf_kf_mul #(
      .AW(KfCovW),
      .BW(KfJacW),
      .CW(2)
  ) u_l2d (
      .clk(clk),
      .a  (ld_mant_q),
      .b  (lever_d),
      .c  (2'sd0),
      .p  (l2d_p)
  );

  // Align the terms of the three numerators
  logic signed [ProdW-1:0] ld_t;
  logic signed [ProdW-1:0] l2d_t;
  logic [KfExpW-1:0] ld_shift_t;
  wide_t term22_q[2];
  wide_t term23_q[2];
  wide_t term33_q[2];

  otf_delay #(
      .W(ProdW),
      .N(StPv - StLd)
  ) u_ld_t_d (
      .clk(clk),
      .d  (ld_p),
      .q  (ld_t)
  );

  otf_delay #(
      .W(ProdW),
      .N(StPv - StL2d)
  ) u_l2d_t_d (
      .clk(clk),
      .d  (l2d_p),
      .q  (l2d_t)
  );

  otf_delay #(
      .W(KfExpW),
      .N(StPv - StLdNorm)
  ) u_ld_shift_t_d (
      .clk(clk),
      .d  (ld_shift_q),
      .q  (ld_shift_t)
  );

  always_ff @(posedge clk) begin
    term22_q[0] <= GW'(dm_pv) <<< de_pv;
    term22_q[1] <= GW'(pv_p[0]) <<< gv_pv;
    term23_q[0] <= GW'(pv_p[1]) <<< gv_pv;
    term23_q[1] <= place(GW'(ld_t), 14 - int'(de_pv));
    term33_q[0] <= GW'(pv_p[2]) <<< gv_pv;
    term33_q[1] <= shift_up(GW'(l2d_t), 28 - int'(de_pv) - int'(ld_shift_t));
  end

  // Add the terms
  wide_t num_q[3];

  always_ff @(posedge clk) begin
    num_q[0] <= term22_q[0] + term22_q[1];
    num_q[1] <= term23_q[0] - term23_q[1];
    num_q[2] <= term33_q[0] + term33_q[1];
  end

  // Normalise the numerators to state-word mantissas, the diagonal rounded up and P(2, 3) toward zero
  logic signed [KfCovW-1:0] num_mant_q[3];
  logic [KfExpW-1:0] num_shift_q[3];

  always_ff @(posedge clk) begin
    int unsigned len;
    int unsigned shift;
    wide_t value;
    for (int m = 0; m < 3; m++) begin
      len   = kf_bitlen(num_q[m]);
      shift = (len > KfCovW - 1) ? len - (KfCovW - 1) : 0;
      value = (shift == 0) ? num_q[m] : shift_round(num_q[m], int'(shift), m != 1);
      if (value > GW'((1 << (KfCovW - 1)) - 1)) begin
        value = value >>> 1;
        shift = shift + 1;
      end
      num_shift_q[m] <= KfExpW'(shift);
      num_mant_q[m]  <= KfCovW'(value);
    end
  end

  // Wait for the inverse
  logic signed [KfCovW-1:0] mant_q[4];
  logic [KfExpW-1:0] shift_q[4];
  logic [KfExpW:0] dv_exp_d;

  otf_delay #(
      .W(3 * (KfCovW + KfExpW)),
      .N(StQ - StNorm)
  ) u_num_d (
      .clk(clk),
      .d({
        num_mant_q[0], num_mant_q[1], num_mant_q[2], num_shift_q[0], num_shift_q[1], num_shift_q[2]
      }),
      .q({mant_q[0], mant_q[1], mant_q[2], shift_q[0], shift_q[1], shift_q[2]})
  );

  otf_delay #(
      .W(KfCovW + 2 * KfExpW + 1),
      .N(StQ - StPv - 1)
  ) u_dv_d (
      .clk(clk),
      .d  ({dv_mant_q, dv_shift_q, dv_exp_q}),
      .q  ({mant_q[3], shift_q[3], dv_exp_d})
  );

  // Round the inverse of S11 and find the scale of the identities
  logic signed [KfMantW-1:0] inv11_d;
  logic [KfExpW-1:0] n_d;
  logic signed [KfExpW-1:0] e1_d;
  logic signed [KW-1:0] inv_mant_q;
  logic signed [KfShiftW-1:0] base_q;

  otf_delay #(
      .W(KfMantW + 2 * KfExpW),
      .N(StQ - InvLat - 1)
  ) u_inv_d (
      .clk(clk),
      .d  ({inv11, n, e1}),
      .q  ({inv11_d, n_d, e1_d})
  );

  always_ff @(posedge clk) begin
    logic [KfExpW-1:0] shift;
    shift = kf_mant_shift(GW'(inv11_d));
    inv_mant_q <= kf_mant(GW'(inv11_d), shift);
    base_q <= KfShiftW'(int'(n_d) + 2 * int'(e1_d) - 1 - int'(shift));
  end

  // Divide by S
  logic signed [ProdW-1:0] quot_p[4];
  logic [KfExpW-1:0] shift_d[4];
  logic [KfExpW:0] dv_exp_d2;
  logic signed [KfShiftW-1:0] base_d2;

  for (genvar m = 0; m < 4; m++) begin : g_quot
    otf_kf_mul #(
        .AW(KfCovW),
        .BW(KW),
        .CW(2)
    ) u_quot (
        .clk(clk),
        .a  (mant_q[m]),
        .b  (inv_mant_q),
        .c  (2'sd0),
        .p  (quot_p[m])
    );
  end

  otf_delay #(
      .W(4 * KfExpW + KfExpW + 1),
      .N(2)
  ) u_shift_quot_d (
      .clk(clk),
      .d  ({shift_q[0], shift_q[1], shift_q[2], shift_q[3], dv_exp_d}),
      .q  ({shift_d[0], shift_d[1], shift_d[2], shift_d[3], dv_exp_d2})
  );

  otf_delay #(
      .W(KfShiftW),
      .N(2)
  ) u_base_d (
      .clk(clk),
      .d  (base_q),
      .q  (base_d2)
  );

  // Place the new words and the new minor
  kf_cov_t word_q[3];
  logic [MW-1:0] new_mant_q;
  logic [EW-1:0] new_exp_q;
  logic flag_q;

  always_ff @(posedge clk) begin
    logic [KfCovW:0] placed;
    logic over;
    int scale;
    int exp;
    int unsigned len;
    over = 1'b0;
    for (int m = 0; m < 3; m++) begin
      placed = place_word(GW'(quot_p[m]), int'(base_d2) - int'(shift_d[m]), m != 1);
      over   = over || placed[KfCovW];
      if (m != 1 && $signed(placed[KfCovW-1:0]) < 1) begin
        over = 1'b1;
        placed[KfCovW-1:0] = KfCovW'(1);
      end
      word_q[m] <= placed[KfCovW-1:0];
    end
    len   = kf_bitlen(GW'(quot_p[3]));
    scale = int'(base_d2) - int'(shift_d[3]) - int'(dv_exp_d2);
    exp   = int'(len) - int'(MW) - scale;
    if (exp < 0) exp = 0;
    if (exp >= (1 << EW)) begin
      over = 1'b1;
      new_mant_q <= '1;
      new_exp_q  <= '1;
    end else begin
      new_mant_q <= MW'(kf_shf(GW'(quot_p[3]), scale + exp));
      new_exp_q  <= EW'(exp);
    end
    flag_q <= over;
  end

  // Carry the regime, the clamp of the field and the choice to store the minor to the output
  logic prior_q3;
  logic exp_flag_q3;
  logic store_q3;
  logic prior_out;
  logic exp_flag_out;
  logic store_out;
  logic flag_out;
  logic [MW-1:0] new_mant_out;
  logic [EW-1:0] new_exp_out;

  otf_delay #(
      .W(3),
      .N(StOut - 1)
  ) u_regime_d (
      .clk(clk),
      .d  ({prior, exp_flag_q1, field_zero_q1}),
      .q  ({prior_q3, exp_flag_q3, store_q3})
  );

  otf_delay #(
      .W(3 * KfCovW + MW + EW + 4),
      .N(OutLat - StOut)
  ) u_out_d (
      .clk(clk),
      .d({
        word_q[0],
        word_q[1],
        word_q[2],
        new_mant_q,
        new_exp_q,
        flag_q,
        prior_q3,
        exp_flag_q3,
        store_q3
      }),
      .q({
        p22_out,
        p23_out,
        p33_out,
        new_mant_out,
        new_exp_out,
        flag_out,
        prior_out,
        exp_flag_out,
        store_out
      })
  );

  // Keep the new minor only after the first update of the regime
  assign minor_mant_out = (prior_out && store_out) ? new_mant_out : '0;
  assign minor_exp_out  = (prior_out && store_out) ? new_exp_out : '0;
  assign sat            = prior_out && (flag_out || exp_flag_out);
  assign prior_res      = prior_out;

endmodule
