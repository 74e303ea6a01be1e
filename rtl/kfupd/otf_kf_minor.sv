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
  localparam int unsigned StMinor = 8;
  localparam int unsigned StHq = LenLat + 5;
  localparam int unsigned StSquare = ULat + 6;
  localparam int unsigned StY = SLat + 4;
  localparam int unsigned StRest = StY + 4;
  localparam int unsigned StVeff = StRest + 4;
  localparam int unsigned StVq = StVeff + 2;
  localparam int unsigned StPv = StVq + 2;
  localparam int unsigned StLd = LenLat + 2;
  localparam int unsigned StLdNorm = LenLat + 4;
  localparam int unsigned StL2d = StLdNorm + 2;
  localparam int unsigned StTerms = StPv + 1;
  localparam int unsigned StNorm = StTerms + 3;
  localparam int unsigned StQ = (StNorm >= InvLat + 1) ? StNorm + 1 : InvLat + 2;
  localparam int unsigned StOut = StQ + 4;

  if (StSquare > StY || StHq > StRest || VarLat > StRest + 3 || StL2d > StPv || StVq <= StMinor
      || StMinor > LenLat || StOut > OutLat) begin : g_plan_check
    $error("otf_kf_minor: stage plan does not fit the worker");
  end

  typedef logic signed [GW-1:0] wide_t;

  // Round half up to the right, or shift left
  function automatic wide_t place(input wide_t x, input int amount);
    if (amount >= 1) return kf_rshr_var(x, amount);
    return x <<< (-amount);
  endfunction

  // Shift right rounding up, or toward zero
  // The shift is taken first and the rounding added as an increment when a dropped bit is set, which equals
  // adding 2^amount - 1 ahead of the shift.
  function automatic logic [GW-1:0] low_mask(input int amount);
    return ~({GW{1'b1}} << amount);
  endfunction

  function automatic wide_t shift_round(input wide_t x, input int amount, input logic up);
    logic inc;
    inc = (up || x < 0) && ((x & low_mask(amount)) != '0);
    return (x >>> amount) + GW'(inc);
  endfunction

  // Shift right rounding up, or shift left
  function automatic wide_t shift_up(input wide_t x, input int amount);
    if (amount >= 1) return shift_round(x, amount, 1'b1);
    return x <<< (-amount);
  endfunction

  // Check the regime and find the exponents of the narrow words of the minor
  logic cross_zero;
  kf_cov_t p22_q1;
  kf_cov_t p23_q1;
  kf_cov_t p33_q1;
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
    prior <= cross_zero && (minor_mant != '0 || cov[kf_tri(2, 3)] == '0);
    p22_q1 <= cov[kf_tri(2, 2)];
    p23_q1 <= cov[kf_tri(2, 3)];
    p33_q1 <= cov[kf_tri(3, 3)];
    p33_shift_q1 <= kf_mant_shift(GW'($signed(cov[kf_tri(3, 3)])));
    p23_shift_q1 <= kf_mant_shift(GW'($signed(cov[kf_tri(2, 3)])));
    field_zero_q1 <= minor_mant == '0;
    field_mant_q1 <= minor_mant;
    field_exp_q1 <= (minor_exp > EW'(MinorExpMax)) ? EW'(MinorExpMax) : minor_exp;
    exp_flag_q1 <= minor_mant != '0 && minor_exp > EW'(MinorExpMax);
  end

  // Round the narrow words
  kf_cov_t p22_q2;
  kf_cov_t p23_q2;
  logic signed [KW-1:0] p33_mant_q2;
  logic signed [KW-1:0] p23_mant_q2;

  always_ff @(posedge clk) begin
    p22_q2 <= p22_q1;
    p23_q2 <= p23_q1;
    p33_mant_q2 <= kf_mant(GW'($signed(p33_q1)), p33_shift_q1);
    p23_mant_q2 <= kf_mant(GW'($signed(p23_q1)), p23_shift_q1);
  end

  // Form the minor from the words when the state carries none
  logic signed [ProdW-1:0] diag_p;
  logic signed [ProdW-1:0] off_p;
  logic [KfExpW-1:0] p33_shift_d4;
  logic [KfExpW-1:0] p23_shift_d4;
  logic field_zero_d7;
  logic [MW-1:0] field_mant_d7;
  logic [EW-1:0] field_exp_d7;
  wide_t diag_q5;
  wide_t off_q5;
  wide_t words_q6;

  otf_kf_mul #(
      .AW(KfCovW),
      .BW(KW),
      .CW(2)
  ) u_words_diag (
      .clk(clk),
      .a  (p22_q2),
      .b  (p33_mant_q2),
      .c  (2'sd0),
      .p  (diag_p)
  );

  otf_kf_mul #(
      .AW(KfCovW),
      .BW(KW),
      .CW(2)
  ) u_words_off (
      .clk(clk),
      .a  (p23_q2),
      .b  (p23_mant_q2),
      .c  (2'sd0),
      .p  (off_p)
  );

  otf_delay #(
      .W(2 * KfExpW),
      .N(3)
  ) u_shift_d (
      .clk(clk),
      .d  ({p33_shift_q1, p23_shift_q1}),
      .q  ({p33_shift_d4, p23_shift_d4})
  );

  otf_delay #(
      .W(1 + MW + EW),
      .N(StMinor - 2)
  ) u_field_d (
      .clk(clk),
      .d  ({field_zero_q1, field_mant_q1, field_exp_q1}),
      .q  ({field_zero_d7, field_mant_d7, field_exp_d7})
  );

  always_ff @(posedge clk) begin
    diag_q5 <= GW'(diag_p) <<< p33_shift_d4;
    off_q5  <= GW'(off_p) <<< p23_shift_d4;
  end

  always_ff @(posedge clk) begin
    wide_t value;
    value = diag_q5 - off_q5;
    words_q6 <= (value < 0) ? '0 : value;
  end

  // Pick the minor from the field or from the words
  wide_t words_q7;
  // Keep FSM extraction off the length register, which Yosys would recode and leave without a driver
  (* fsm_encoding = "none" *) logic [KfExpW-1:0] words_len_q7;
  logic [MW-1:0] dm_q8;
  logic [EW-1:0] de_q8;

  always_ff @(posedge clk) begin
    words_q7 <= words_q6;
    words_len_q7 <= KfExpW'(kf_bitlen(words_q6));
  end

  always_ff @(posedge clk) begin
    if (!field_zero_d7) begin
      dm_q8 <= field_mant_d7;
      de_q8 <= field_exp_d7;
    end else if (words_len_q7 > KfExpW'(MW)) begin
      dm_q8 <= MW'(words_q7 >>> (words_len_q7 - KfExpW'(MW)));
      de_q8 <= EW'(words_len_q7 - KfExpW'(MW));
    end else begin
      dm_q8 <= MW'(words_q7);
      de_q8 <= '0;
    end
  end

  // Square H1, which comes from a clamp and is registered first
  logic signed [KfJacW-1:0] h1_q;
  logic signed [2*KfJacW:0] h1sq_p;
  logic signed [GW-1:0] h1sq_q;
  logic [KfExpW-1:0] gh_shift_q;
  logic signed [KW-1:0] hq_q;
  logic [KfExpW-1:0] gh_q;

  always_ff @(posedge clk) begin
    h1_q <= h1;
  end

  otf_kf_mul #(
      .AW(KfJacW),
      .BW(KfJacW),
      .CW(2)
  ) u_h1sq (
      .clk(clk),
      .a  (h1_q),
      .b  (h1_q),
      .c  (2'sd0),
      .p  (h1sq_p)
  );

  always_ff @(posedge clk) begin
    h1sq_q     <= GW'(h1sq_p);
    gh_shift_q <= kf_mant_shift(GW'(h1sq_p));
  end

  always_ff @(posedge clk) begin
    hq_q <= kf_mant(h1sq_q, gh_shift_q);
    gh_q <= gh_shift_q;
  end

  // Square U[0][0] against its own mantissa
  logic signed [KfUW-1:0] u00_q1;
  logic [KfExpW-1:0] gu_q1;
  logic signed [KfUW-1:0] u00_q;
  logic signed [KW-1:0] uq_q;
  logic signed [KfUW+KW:0] square_p;
  logic signed [GW-1:0] square_d;
  logic [KfExpW-1:0] gs_shift_q;
  logic signed [KfCovW-1:0] square_q;
  logic [KfExpW-1:0] gs_q;
  logic [KfExpW-1:0] gu_sq;

  always_ff @(posedge clk) begin
    u00_q1 <= u00;
    gu_q1  <= kf_mant_shift(GW'(u00));
  end

  always_ff @(posedge clk) begin
    u00_q <= u00_q1;
    uq_q  <= kf_mant(GW'(u00_q1), gu_q1);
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
      .N(StSquare - ULat - 1)
  ) u_gu_d (
      .clk(clk),
      .d  (gu_q1),
      .q  (gu_sq)
  );

  always_ff @(posedge clk) begin
    int unsigned len;
    len = kf_bitlen(GW'(square_p));
    square_d   <= GW'(square_p);
    gs_shift_q <= (len > KfCovW - 1) ? KfExpW'(len - (KfCovW - 1)) : '0;
  end

  always_ff @(posedge clk) begin
    square_q <= KfCovW'(square_d >>> gs_shift_q);
    gs_q     <= gs_shift_q;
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

  /* verilator lint_off PINCONNECTEMPTY */
  otf_kf_recip u_s00_recip (
      .clk  (clk),
      .frac (s00_frac_q),
      .y    (s00_y),
      .y_neg()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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

  wide_t taken_q;

  always_ff @(posedge clk) begin
    taken_q <= place(GW'(taken_p), int'(taken_shift_d));
  end

  always_ff @(posedge clk) begin
    wide_t value;
    value = GW'($signed(p00_rest)) - taken_q;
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
      .N(StRest + 3 - VarLat)
  ) u_v1_d (
      .clk(clk),
      .d  (v1),
      .q  (v1_cond)
  );

  wide_t cond_q;

  always_ff @(posedge clk) begin
    cond_q <= kf_rshr_var(GW'(cond_p), 40 - int'(gh_cond));
  end

  always_ff @(posedge clk) begin
    veff_q <= GW'(v1_cond) + cond_q;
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
      .d  ({dm_q8, de_q8}),
      .q  ({dm_vq, de_vq})
  );

  wide_t veff_d;
  logic [KfExpW-1:0] gv_shift_q;

  always_ff @(posedge clk) begin
    veff_d     <= veff_q;
    gv_shift_q <= kf_mant_shift(veff_q);
  end

  always_ff @(posedge clk) begin
    vq_q <= kf_mant(veff_d, gv_shift_q);
    gv_q <= gv_shift_q;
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
  logic signed [ProdW-1:0] dv_q;
  logic [KfExpW-1:0] dv_shift_q;
  logic [KfExpW:0] dv_exp_q;
  logic signed [KfCovW-1:0] dv_mant_q2;
  logic [KfExpW-1:0] dv_shift_q2;
  logic [KfExpW:0] dv_exp_q2;

  always_ff @(posedge clk) begin
    int unsigned len;
    len = kf_bitlen(GW'(pv_p[3]));
    dv_q <= pv_p[3];
    dv_shift_q <= (len > KfCovW - 1) ? KfExpW'(len - (KfCovW - 1)) : '0;
    dv_exp_q <= (KfExpW + 1)'(de_pv) + (KfExpW + 1)'(gv_pv);
  end

  always_ff @(posedge clk) begin
    dv_mant_q2  <= KfCovW'(GW'(dv_q) >>> dv_shift_q);
    dv_shift_q2 <= dv_shift_q;
    dv_exp_q2   <= dv_exp_q;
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
      .d  (dm_q8),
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

  logic signed [ProdW-1:0] ld_q;
  logic [KfExpW-1:0] ld_len_shift_q;

  always_ff @(posedge clk) begin
    int unsigned len;
    len = kf_bitlen(GW'(ld_p));
    ld_q <= ld_p;
    ld_len_shift_q <= (len > KfCovW - 1) ? KfExpW'(len - (KfCovW - 1)) : '0;
  end

  always_ff @(posedge clk) begin
    int unsigned shift;
    wide_t value;
    shift = int'(ld_len_shift_q);
    value = (shift == 0 || ld_q < 0) ? (GW'(ld_q) >>> shift) :
        shift_round(GW'(ld_q), int'(shift), 1'b1);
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
      .N(StVq - StLdNorm)
  ) u_ld_shift_t_d (
      .clk(clk),
      .d  (ld_shift_q),
      .q  (ld_shift_t)
  );

  // Find the exponents of the lever terms ahead of their shifts
  logic signed [KfShiftW-1:0] ld_amount_q;
  logic signed [KfShiftW-1:0] l2d_amount_q;
  logic signed [KfShiftW-1:0] ld_amount_t;
  logic signed [KfShiftW-1:0] l2d_amount_t;

  always_ff @(posedge clk) begin
    ld_amount_q  <= KfShiftW'(14 - int'(de_vq));
    l2d_amount_q <= KfShiftW'(28 - int'(de_vq) - int'(ld_shift_t));
  end

  otf_delay #(
      .W(2 * KfShiftW),
      .N(StPv - StVq - 1)
  ) u_amount_t_d (
      .clk(clk),
      .d  ({ld_amount_q, l2d_amount_q}),
      .q  ({ld_amount_t, l2d_amount_t})
  );

  always_ff @(posedge clk) begin
    term22_q[0] <= GW'(dm_pv) <<< de_pv;
    term22_q[1] <= GW'(pv_p[0]) <<< gv_pv;
    term23_q[0] <= GW'(pv_p[1]) <<< gv_pv;
    term23_q[1] <= place(GW'(ld_t), int'(ld_amount_t));
    term33_q[0] <= GW'(pv_p[2]) <<< gv_pv;
    term33_q[1] <= shift_up(GW'(l2d_t), int'(l2d_amount_t));
  end

  // Add the terms
  wide_t num_q[3];

  always_ff @(posedge clk) begin
    num_q[0] <= term22_q[0] + term22_q[1];
    num_q[1] <= term23_q[0] - term23_q[1];
    num_q[2] <= term33_q[0] + term33_q[1];
  end

  // Normalise the numerators to state-word mantissas, the diagonal rounded up and P(2, 3) toward zero
  wide_t num_d[3];
  logic [KfExpW-1:0] num_len_shift_q[3];
  logic signed [KfCovW-1:0] num_mant_q[3];
  logic [KfExpW-1:0] num_shift_q[3];

  always_ff @(posedge clk) begin
    int unsigned len;
    for (int m = 0; m < 3; m++) begin
      len = kf_bitlen(num_q[m]);
      num_d[m] <= num_q[m];
      num_len_shift_q[m] <= (len > KfCovW - 1) ? KfExpW'(len - (KfCovW - 1)) : '0;
    end
  end

  always_ff @(posedge clk) begin
    int unsigned shift;
    wide_t value;
    for (int m = 0; m < 3; m++) begin
      shift = int'(num_len_shift_q[m]);
      value = (shift == 0) ? num_d[m] : shift_round(num_d[m], int'(shift), m != 1);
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
      .N(StQ - StPv - 2)
  ) u_dv_d (
      .clk(clk),
      .d  ({dv_mant_q2, dv_shift_q2, dv_exp_q2}),
      .q  ({mant_q[3], shift_q[3], dv_exp_d})
  );

  // Round the inverse of S11 and find the scale of the identities
  logic signed [KfMantW-1:0] inv11_d;
  logic [KfExpW-1:0] n_d;
  logic signed [KfExpW-1:0] e1_d;
  logic signed [KfMantW-1:0] inv11_q;
  logic [KfExpW-1:0] inv_shift_q;
  logic [KfExpW-1:0] n_q;
  logic signed [KfExpW-1:0] e1_q;
  logic signed [KW-1:0] inv_mant_q;
  logic signed [KfShiftW-1:0] base_q;

  otf_delay #(
      .W(KfMantW + 2 * KfExpW),
      .N(StQ - InvLat - 2)
  ) u_inv_d (
      .clk(clk),
      .d  ({inv11, n, e1}),
      .q  ({inv11_d, n_d, e1_d})
  );

  always_ff @(posedge clk) begin
    inv11_q     <= inv11_d;
    inv_shift_q <= kf_mant_shift(GW'(inv11_d));
    n_q         <= n_d;
    e1_q        <= e1_d;
  end

  always_ff @(posedge clk) begin
    inv_mant_q <= kf_mant(GW'(inv11_q), inv_shift_q);
    base_q <= KfShiftW'(int'(n_q) + 2 * int'(e1_q) - 1 - int'(inv_shift_q));
  end

  // Divide by S, and find the exponents of the new words and the new minor while the products form
  localparam int unsigned AmountW = KfShiftW + 2;
  localparam int unsigned ScaleW = KfShiftW + 3;

  logic signed [  ProdW-1:0] quot_p  [4];
  logic signed [AmountW-1:0] amount_q[3];
  logic signed [AmountW-1:0] amount_d[3];
  logic signed [ ScaleW-1:0] scale_q;
  logic signed [ ScaleW-1:0] scale_d;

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

  always_ff @(posedge clk) begin
    for (int m = 0; m < 3; m++) begin
      amount_q[m] <= AmountW'(int'(base_q) - int'(shift_q[m]));
    end
    scale_q <= ScaleW'(int'(base_q) - int'(shift_q[3]) - int'(dv_exp_d));
  end

  otf_delay #(
      .W(3 * AmountW + ScaleW),
      .N(1)
  ) u_amount_d (
      .clk(clk),
      .d  ({amount_q[0], amount_q[1], amount_q[2], scale_q}),
      .q  ({amount_d[0], amount_d[1], amount_d[2], scale_d})
  );

  // Shift the new words, rounding the diagonal up and P(2, 3) toward zero, and size the new minor
  localparam int unsigned MinorShiftW = ScaleW + 1;

  logic signed [ProdW-1:0] word_value_q[3];
  logic [2:0] word_right_q;
  logic [2:0] word_inc_q;
  logic [2:0] word_over_q;
  logic signed [ProdW-1:0] minor_value_q;
  logic signed [MinorShiftW-1:0] minor_shift_q;
  logic [EW-1:0] minor_exp_q;
  logic minor_big_q;

  always_ff @(posedge clk) begin
    int amount;
    int scale;
    int exp;
    int unsigned len;
    for (int m = 0; m < 3; m++) begin
      amount = int'(amount_d[m]);
      word_right_q[m] <= amount >= 1;
      word_inc_q[m]   <= 1'b0;
      word_over_q[m]  <= 1'b0;
      if (amount >= 1) begin
        word_value_q[m] <= ProdW'(GW'(quot_p[m]) >>> amount);
        word_inc_q[m]   <= (m != 1 || quot_p[m] < 0) && ((GW'(quot_p[m]) & low_mask(amount)) != '0);
      end else if (quot_p[m] != 0 && int'(kf_bitlen(
              GW'(quot_p[m])
          )) - amount > int'(KfCovW) - 1) begin
        word_over_q[m] <= 1'b1;
        word_value_q[m] <= quot_p[m][ProdW-1] ? -(ProdW'(1) <<< (KfCovW - 1)) : (ProdW'(1) <<< (KfCovW - 1));
      end else begin
        word_value_q[m] <= ProdW'(GW'(quot_p[m]) <<< (-amount));
      end
    end
    len   = kf_bitlen(GW'(quot_p[3]));
    scale = int'(scale_d);
    exp   = int'(len) - int'(MW) - scale;
    if (exp < 0) exp = 0;
    minor_value_q <= quot_p[3];
    minor_big_q   <= exp >= (1 << EW);
    minor_shift_q <= MinorShiftW'(scale + exp);
    minor_exp_q   <= EW'(exp);
  end

  // Round and clamp the new words, and place the new minor
  kf_cov_t word_q[3];
  logic [MW-1:0] new_mant_q;
  logic [EW-1:0] new_exp_q;
  logic flag_q;

  always_ff @(posedge clk) begin
    wide_t value;
    logic  over;
    logic  elem_over;
    over = 1'b0;
    for (int m = 0; m < 3; m++) begin
      value = GW'(word_value_q[m]);
      if (word_right_q[m]) value = value + GW'(word_inc_q[m]);
      elem_over = word_over_q[m] || kf_over(value, KfCovW);
      value = kf_clamp(value, KfCovW);
      if (m != 1 && value < 1) begin
        elem_over = 1'b1;
        value = 1;
      end
      over = over || elem_over;
      word_q[m] <= KfCovW'(value);
    end
    if (minor_big_q) begin
      over = 1'b1;
      new_mant_q <= '1;
      new_exp_q  <= '1;
    end else begin
      new_mant_q <= MW'(kf_shf(GW'(minor_value_q), int'(minor_shift_q)));
      new_exp_q  <= minor_exp_q;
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
