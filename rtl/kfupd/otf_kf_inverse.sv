// Kalman innovation inverse

module otf_kf_inverse
  import otf_pkg::*;
  import otf_kf_pkg::*;
(
    input  logic                      clk,
    input  logic signed [   KfSW-1:0] s00,
    input  logic signed [   KfSW-1:0] s01,
    input  logic signed [   KfSW-1:0] s11,
    input  logic signed [ KfExpW-1:0] scale0,
    input  logic signed [ KfExpW-1:0] scale1,
    input  logic                      shrink,
    output logic signed [KfMantW-1:0] inv00,
    output logic signed [KfMantW-1:0] inv01,
    output logic signed [KfMantW-1:0] inv11,
    output logic signed [ KfExpW-1:0] e0,
    output logic signed [ KfExpW-1:0] e1,
    output logic        [ KfExpW-1:0] n,
    output logic                      sat
);

  localparam int unsigned MW = KfMantW;

  // Scale S so that its diagonal has 25 or 26 bits
  localparam int unsigned KW = KfKapW;
  localparam logic signed [KfGainW-1:0] MantMax = KfGainW'((1 << (KW - 1)) - 1);

  logic signed [KfGainW-1:0] b_raw;
  logic signed [KfGainW-1:0] c_raw;
  logic signed [KfGainW-1:0] c_sat;
  logic signed [KfGainW-1:0] b_round;
  logic signed [KfGainW-1:0] c_round_neg;
  logic signed [MW-1:0] a_q;
  logic signed [MW-1:0] b_q;
  logic signed [MW-1:0] c_q;
  logic signed [KW-1:0] b_narrow_q;
  logic signed [KW-1:0] c_neg_narrow_q;
  logic signed [KfExpW-1:0] h0_q;
  logic signed [KfExpW-1:0] h1_q;
  logic c_flag_q;

  assign b_raw = kf_shf(KfGainW'(s11), 2 * int'(scale1));
  assign c_raw = kf_shf(KfGainW'(s01), int'(scale0) + int'(scale1));
  assign c_sat = kf_clamp(c_raw, MW);
  // Round b up and c toward zero, so that the narrow determinant is never below the exact one
  // The determinant takes -c, rounded from the complement of c so that no negation comes ahead of its
  // partial products.
  assign b_round = (b_raw + KfGainW'((1 << KfDetShift) - 1)) >>> KfDetShift;
  assign c_round_neg = (~c_sat + ((c_sat > 0) ? KfGainW'(1 << KfDetShift) : KfGainW'(1))) >>> KfDetShift;

  always_ff @(posedge clk) begin
    a_q <= MW'(kf_shf(KfGainW'(s00), 2 * int'(scale0)));
    b_q <= MW'(b_raw);
    c_q <= MW'(c_sat);
    b_narrow_q <= KW'((b_round > MantMax) ? MantMax : b_round);
    c_neg_narrow_q <= KW'((c_round_neg > MantMax) ? MantMax :
                          ((c_round_neg < -MantMax) ? -MantMax : c_round_neg));
    c_flag_q <= kf_over(c_raw, MW);
    h0_q <= scale0;
    h1_q <= scale1;
  end

  // Form the determinant from narrow second operands, without its low KfDetShift bits
  // verilator lint_off UNUSEDSIGNAL
  logic signed [MW+KW+1:0] det_p;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [KfDetNarrowW-1:0] det_raw;
  logic flag_d3;

  otf_kf_mul2 #(
      .AW(MW),
      .BW(KW),
      .CW(2)
  ) u_det (
      .clk(clk),
      .a0 (a_q),
      .b0 (b_narrow_q),
      .a1 (c_q),
      .b1 (c_neg_narrow_q),
      .c  (2'sd0),
      .p  (det_p)
  );

  otf_delay #(
      .W(1),
      .N(2)
  ) u_cflag_d (
      .clk(clk),
      .d  (c_flag_q),
      .q  (flag_d3)
  );

  assign det_raw = KfDetNarrowW'(det_p);

  // Clamp the determinant and normalise it to a 26-bit mantissa
  logic [KfExpW-1:0] n_q4;
  logic [KfMdW-1:0] md_q4;
  logic flag_q4;

  always_ff @(posedge clk) begin
    if (det_raw < 1) begin
      n_q4  <= KfExpW'(1 + KfDetShift);
      md_q4 <= KfMdW'(1) << (KfMdW - 1);
    end else begin
      n_q4  <= KfExpW'(kf_bitlen(KfGainW'(det_raw)) + KfDetShift);
      md_q4 <= KfMdW'(kf_shf(KfGainW'(det_raw), int'(kf_bitlen(KfGainW'(det_raw))) - KfMdW));
    end
    flag_q4 <= flag_d3 || (det_raw < 1);
  end

  // Seed the reciprocal from the table
  logic signed [KfSeedW-1:0] y;
  logic signed [KfSeedW-1:0] y_neg;
  logic [KfMdW-1:0] md_d7;
  logic signed [MW-1:0] a_d7;
  logic signed [MW-1:0] b_d7;
  logic signed [MW-1:0] c_d7;

  otf_kf_recip u_recip (
      .clk  (clk),
      .frac (md_q4[KfMdW-2-:KfFracW]),
      .y    (y),
      .y_neg(y_neg)
  );

  otf_delay #(
      .W(KfMdW),
      .N(3)
  ) u_md_d (
      .clk(clk),
      .d  (md_q4),
      .q  (md_d7)
  );

  otf_delay #(
      .W(3 * MW),
      .N(6)
  ) u_adj_d (
      .clk(clk),
      .d  ({a_q, b_q, c_q}),
      .q  ({a_d7, b_d7, c_d7})
  );

  // Scale the adjugate by the seed and find the error of the seed
  logic signed [KfMdW+KfSeedW+1:0] err_p;
  logic signed [MW+KfSeedW:0] ya_p;
  logic signed [MW+KfSeedW:0] yb_p;
  logic signed [MW+KfSeedW:0] yc_p;
  logic signed [KfSeedW-1:0] em;
  logic signed [MW-1:0] ya;
  logic signed [MW-1:0] yb;
  logic signed [MW-1:0] yc;
  logic signed [KfGainW-1:0] yc_raw;

  otf_kf_mul #(
      .AW(KfMdW + 1),
      .BW(KfSeedW),
      .CW(43)
  ) u_err (
      .clk(clk),
      .a  ($signed({1'b0, md_d7})),
      .b  (y_neg),
      .c  (43'((64'd1 << 41) + 256)),
      .p  (err_p)
  );

  otf_kf_mul #(
      .AW(MW),
      .BW(KfSeedW),
      .CW(17)
  ) u_ya (
      .clk(clk),
      .a  (a_d7),
      .b  (y),
      .c  (17'(1 << 15)),
      .p  (ya_p)
  );

  otf_kf_mul #(
      .AW(MW),
      .BW(KfSeedW),
      .CW(17)
  ) u_yb (
      .clk(clk),
      .a  (b_d7),
      .b  (y),
      .c  (17'(1 << 15)),
      .p  (yb_p)
  );

  otf_kf_mul #(
      .AW(MW),
      .BW(KfSeedW),
      .CW(17)
  ) u_yc (
      .clk(clk),
      .a  (c_d7),
      .b  (y_neg),
      .c  (17'(1 << 15)),
      .p  (yc_p)
  );

  assign em     = KfSeedW'(err_p >>> 9);
  assign ya     = MW'(ya_p >>> 16);
  assign yb     = MW'(yb_p >>> 16);
  assign yc_raw = KfGainW'(yc_p >>> 16);
  assign yc     = MW'(kf_clamp(yc_raw, MW));

  // Apply the Newton step to the scaled adjugate
  // On a wide ratio the addend takes 2^-KfInvShrink of the value away, so that the covariance update never
  // removes more than the exact product.
  localparam int unsigned CorrCW = MW + 33;

  logic shrink_d9;
  logic signed [CorrCW-1:0] cut_a;
  logic signed [CorrCW-1:0] cut_b;
  logic signed [CorrCW-1:0] cut_c;

  otf_delay #(
      .W(1),
      .N(8)
  ) u_shrink_d (
      .clk(clk),
      .d  (shrink),
      .q  (shrink_d9)
  );

  assign cut_a = shrink_d9 ? (CorrCW'(ya) <<< (32 - KfInvShrink)) : '0;
  assign cut_b = shrink_d9 ? (CorrCW'(yb) <<< (32 - KfInvShrink)) : '0;
  assign cut_c = shrink_d9 ? (CorrCW'(yc) <<< (32 - KfInvShrink)) : '0;
  logic signed [CorrCW:0] s00_p;
  logic signed [CorrCW:0] s11_p;
  logic signed [CorrCW:0] s01_p;

  otf_kf_mul #(
      .AW(MW),
      .BW(KfSeedW),
      .CW(CorrCW)
  ) u_s00 (
      .clk(clk),
      .a  (yb),
      .b  (em),
      .c  ((CorrCW'(yb) <<< 32) - cut_b + (CorrCW'(1) <<< 31)),
      .p  (s00_p)
  );

  otf_kf_mul #(
      .AW(MW),
      .BW(KfSeedW),
      .CW(CorrCW)
  ) u_s11 (
      .clk(clk),
      .a  (ya),
      .b  (em),
      .c  ((CorrCW'(ya) <<< 32) - cut_a + (CorrCW'(1) <<< 31)),
      .p  (s11_p)
  );

  otf_kf_mul #(
      .AW(MW),
      .BW(KfSeedW),
      .CW(CorrCW)
  ) u_s01 (
      .clk(clk),
      .a  (yc),
      .b  (em),
      .c  ((CorrCW'(yc) <<< 32) - cut_c + (CorrCW'(1) <<< 31)),
      .p  (s01_p)
  );

  // Register the inverse with its exponents
  logic [KfExpW-1:0] n_d11;
  logic signed [KfExpW-1:0] h0_d11;
  logic signed [KfExpW-1:0] h1_d11;
  logic flag_d11;
  logic yc_flag_d11;
  logic signed [KfGainW-1:0] s00_raw;
  logic signed [KfGainW-1:0] s11_raw;
  logic signed [KfGainW-1:0] s01_raw;

  otf_delay #(
      .W(KfExpW),
      .N(7)
  ) u_n_d (
      .clk(clk),
      .d  (n_q4),
      .q  (n_d11)
  );

  otf_delay #(
      .W(2 * KfExpW),
      .N(10)
  ) u_h_d (
      .clk(clk),
      .d  ({h0_q, h1_q}),
      .q  ({h0_d11, h1_d11})
  );

  otf_delay #(
      .W(1),
      .N(7)
  ) u_flag_d (
      .clk(clk),
      .d  (flag_q4),
      .q  (flag_d11)
  );

  otf_delay #(
      .W(1),
      .N(2)
  ) u_yc_flag_d (
      .clk(clk),
      .d  (kf_over(yc_raw, MW)),
      .q  (yc_flag_d11)
  );

  assign s00_raw = KfGainW'(s00_p >>> 32);
  assign s11_raw = KfGainW'(s11_p >>> 32);
  assign s01_raw = KfGainW'(s01_p >>> 32);

  always_ff @(posedge clk) begin
    inv00 <= MW'(kf_clamp(s00_raw, MW));
    inv11 <= MW'(kf_clamp(s11_raw, MW));
    inv01 <= MW'(kf_clamp(s01_raw, MW));
    e0 <= h0_d11;
    e1 <= h1_d11;
    n <= n_d11;
    sat <= flag_d11 || yc_flag_d11 || kf_over(
        s00_raw, MW
    ) || kf_over(
        s11_raw, MW
    ) || kf_over(
        s01_raw, MW
    );
  end

endmodule
