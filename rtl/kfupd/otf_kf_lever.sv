// Kalman d0 lever

module otf_kf_lever
  import otf_pkg::*;
  import otf_kf_pkg::*;
#(
    parameter bit FIT_D0 = 1'b0,
    parameter int unsigned XW = 18,
    localparam int unsigned D0TermW = KfParW + 3
) (
    input  logic                      clk,
    input  logic        [RadiusW-1:0] r,
    input  logic        [RadiusW-1:0] rt,
    input  kf_par_t                   d0,
    input  logic signed [     XW-1:0] x2,
    input  logic signed [     XW-1:0] xt2,
    input  logic signed [     XW-1:0] x4,
    input  logic signed [     XW-1:0] xt4,
    output logic signed [ KfJacW-1:0] lever,
    output logic signed [D0TermW-1:0] d0_term,
    output logic                      sat
);

  localparam int unsigned RW = RadiusW + 1;

  logic signed [RW-1:0] r_s;
  logic signed [RW-1:0] rt_s;

  assign r_s  = $signed({1'b0, r});
  assign rt_s = $signed({1'b0, rt});

  // Normalise both radii for the reciprocal
  // The table reads the bits below the leading one, down to bit 7
  // verilator lint_off UNUSEDSIGNAL
  logic [KfMdW-1:0] r_mant;
  logic [KfMdW-1:0] rt_mant;
  // verilator lint_on UNUSEDSIGNAL
  logic [KfFracW-1:0] r_frac_q;
  logic [KfFracW-1:0] rt_frac_q;
  logic [KfExpW-1:0] r_len_q;
  logic [KfExpW-1:0] rt_len_q;
  logic r_zero_q;
  logic rt_zero_q;

  assign r_mant  = KfMdW'(r) << (KfMdW - kf_bitlen(KfGainW'(r_s)));
  assign rt_mant = KfMdW'(rt) << (KfMdW - kf_bitlen(KfGainW'(rt_s)));

  always_ff @(posedge clk) begin
    r_len_q   <= KfExpW'(kf_bitlen(KfGainW'(r_s)));
    rt_len_q  <= KfExpW'(kf_bitlen(KfGainW'(rt_s)));
    r_frac_q  <= r_mant[KfMdW-2-:KfFracW];
    rt_frac_q <= rt_mant[KfMdW-2-:KfFracW];
    r_zero_q  <= (r == '0);
    rt_zero_q <= (rt == '0);
  end

  // Take one radian over each radius from the interpolated reciprocal
  logic signed [KfSeedW-1:0] r_recip;
  logic signed [KfSeedW-1:0] rt_recip;
  logic [KfExpW-1:0] r_len_d6;
  logic [KfExpW-1:0] rt_len_d6;
  logic r_zero_d6;
  logic rt_zero_d6;

  /* verilator lint_off PINCONNECTEMPTY */
  otf_kf_recip u_r_recip (
      .clk  (clk),
      .frac (r_frac_q),
      .y    (r_recip),
      .y_neg()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  otf_kf_recip u_rt_recip (
      .clk  (clk),
      .frac (rt_frac_q),
      .y    (rt_recip),
      .y_neg()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  otf_delay #(
      .W(2 * KfExpW + 2),
      .N(5)
  ) u_radius_len_d (
      .clk(clk),
      .d  ({r_len_q, rt_len_q, r_zero_q, rt_zero_q}),
      .q  ({r_len_d6, rt_len_d6, r_zero_d6, rt_zero_d6})
  );

  logic signed [KfSeedW+18:0] r_rad_p;
  logic signed [KfSeedW+18:0] rt_rad_p;

  otf_kf_mul #(
      .AW(KfSeedW),
      .BW(18),
      .CW(2)
  ) u_r_rad (
      .clk(clk),
      .a  (r_recip),
      .b  (18'(KfKi)),
      .c  (2'sd0),
      .p  (r_rad_p)
  );

  otf_kf_mul #(
      .AW(KfSeedW),
      .BW(18),
      .CW(2)
  ) u_rt_rad (
      .clk(clk),
      .a  (rt_recip),
      .b  (18'(KfKi)),
      .c  (2'sd0),
      .p  (rt_rad_p)
  );

  // Shift and clamp in separate stages
  logic signed [KfGainW-1:0] r_rad_raw;
  logic signed [KfGainW-1:0] rt_rad_raw;
  logic signed [KfJacW-1:0] r_rad_q;
  logic signed [KfJacW-1:0] rt_rad_q;
  logic rad_flag_q;

  always_ff @(posedge clk) begin
    r_rad_raw  <= r_zero_d6 ? '0 : kf_rshr_var(KfGainW'(r_rad_p), int'(r_len_d6) + 3);
    rt_rad_raw <= rt_zero_d6 ? '0 : kf_rshr_var(KfGainW'(rt_rad_p), int'(rt_len_d6) + 3);
  end

  always_ff @(posedge clk) begin
    r_rad_q <= KfJacW'(kf_clamp(r_rad_raw, KfJacW));
    rt_rad_q <= KfJacW'(kf_clamp(rt_rad_raw, KfJacW));
    rad_flag_q <= kf_over(r_rad_raw, KfJacW) || kf_over(rt_rad_raw, KfJacW);
  end

  // Form the series factor of the d0 lever at both radii
  logic signed [XW-1:0] x2_d8;
  logic signed [XW-1:0] xt2_d8;
  logic signed [  XW:0] cw_q;
  logic signed [  XW:0] cwt_q;

  otf_delay #(
      .W(2 * XW),
      .N(2)
  ) u_x2_d (
      .clk(clk),
      .d  ({x2, xt2}),
      .q  ({x2_d8, xt2_d8})
  );

  always_ff @(posedge clk) begin
    cw_q <= (XW + 1)'((KfGainW'(1) <<< 17) - kf_rshr(12 * KfGainW'(x2_d8) + 5 * KfGainW'(x4), 3));
    cwt_q <= (XW + 1)'((KfGainW'(1) <<< 17) - kf_rshr(
        12 * KfGainW'(xt2_d8) + 5 * KfGainW'(xt4), 3
    ));
  end

  // Combine the two radii into the lever W
  logic signed [KfJacW-1:0] r_rad_d9;
  logic signed [KfJacW-1:0] rt_rad_d9;
  logic rad_flag_d11;
  logic signed [KfJacW+XW+2:0] lever_p;
  logic signed [KfGainW-1:0] lever_raw;
  logic signed [KfJacW-1:0] lever_q;
  logic lever_flag_q;

  otf_delay #(
      .W(2 * KfJacW),
      .N(1)
  ) u_rad_d (
      .clk(clk),
      .d  ({r_rad_q, rt_rad_q}),
      .q  ({r_rad_d9, rt_rad_d9})
  );

  otf_delay #(
      .W(1),
      .N(3)
  ) u_rad_flag_d (
      .clk(clk),
      .d  (rad_flag_q),
      .q  (rad_flag_d11)
  );

  otf_kf_mul2 #(
      .AW(KfJacW),
      .BW(XW + 1),
      .CW(18)
  ) u_lever (
      .clk(clk),
      .a0 (r_rad_d9),
      .b0 (cw_q),
      .a1 (-rt_rad_d9),
      .b1 (cwt_q),
      .c  (18'(1 << 16)),
      .p  (lever_p)
  );

  assign lever_raw = KfGainW'(lever_p >>> 17);

  always_ff @(posedge clk) begin
    lever_q <= KfJacW'(kf_clamp(lever_raw, KfJacW));
    lever_flag_q <= FIT_D0 && (rad_flag_d11 || kf_over(lever_raw, KfJacW));
  end

  // Bend phi by d0 times the lever
  kf_par_t par4_d12;
  logic signed [KfParW+KfJacW:0] d0_p;
  logic signed [D0TermW-1:0] d0_shift;
  logic signed [D0TermW-1:0] d0_term_d18;

  otf_delay #(
      .W(KfParW),
      .N(12)
  ) u_par4_d (
      .clk(clk),
      .d  (FIT_D0 ? d0 : '0),
      .q  (par4_d12)
  );

  otf_kf_mul #(
      .AW(KfParW),
      .BW(KfJacW),
      .CW(16)
  ) u_d0 (
      .clk(clk),
      .a  (par4_d12),
      .b  (lever_q),
      .c  (16'(1 << 14)),
      .p  (d0_p)
  );

  assign d0_shift = D0TermW'(d0_p >>> 15);

  otf_delay #(
      .W(D0TermW),
      .N(4)
  ) u_d0_term_d (
      .clk(clk),
      .d  (d0_shift),
      .q  (d0_term_d18)
  );

  logic signed [KfJacW-1:0] lever_d15;
  logic lever_flag_d18;

  otf_delay #(
      .W(KfJacW),
      .N(3)
  ) u_lever_d (
      .clk(clk),
      .d  (lever_q),
      .q  (lever_d15)
  );

  otf_delay #(
      .W(1),
      .N(6)
  ) u_lever_flag_d (
      .clk(clk),
      .d  (lever_flag_q),
      .q  (lever_flag_d18)
  );

  assign lever   = lever_d15;
  assign d0_term = d0_term_d18;
  assign sat     = lever_flag_d18;


endmodule
