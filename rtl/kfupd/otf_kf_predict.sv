// Kalman prediction and Jacobian

module otf_kf_predict
  import otf_pkg::*;
  import otf_kf_pkg::*;
#(
    parameter bit FIT_D0 = 1'b0,
    parameter bit SLOPE  = 1'b1
) (
    input  logic                       clk,
    input  kf_par_t     [KfParMax-1:0] par,
    input  logic        [ RadiusW-1:0] r,
    input  logic        [ RadiusW-1:0] rt,
    input  logic signed [    PhiW-1:0] phi,
    input  logic signed [      ZW-1:0] z,
    output logic signed [  KfJacW-1:0] h0,
    output logic signed [  KfJacW-1:0] len,
    output logic signed [  KfJacW-1:0] lever,
    output logic signed [  KfJacW-1:0] h1,
    output logic signed [  KfResW-1:0] rp,
    output logic signed [  KfResW-1:0] rz,
    output logic                       sat
);

  localparam int unsigned RW = RadiusW + 1;
  localparam int unsigned QW = 18;
  localparam int unsigned XW = 18;
  localparam int XMax = (1 << (XW - 1)) - 1;
  localparam int unsigned BendCW = KfParW + RW + 7;
  localparam int unsigned D0TermW = KfParW + 3;

  // Hit radius, reference radius and their difference as signed values
  logic signed [RW-1:0] r_s;
  logic signed [RW-1:0] rt_s;
  logic signed [RW-1:0] dr;
  logic signed [QW-1:0] qh;

  assign r_s  = $signed({1'b0, r});
  assign rt_s = $signed({1'b0, rt});
  assign dr   = r_s - rt_s;
  assign qh   = QW'(par[0] >>> 9);

  // Register dr ahead of its multiply, because its carry chain feeds the partial products
  logic signed [RW-1:0] dr_q;
  kf_par_t par0_q;

  always_ff @(posedge clk) begin
    dr_q   <= dr;
    par0_q <= par[0];
  end

  // Scale the radii by k
  logic signed [RW+18:0] kr_p;
  logic signed [RW+18:0] krt_p;
  logic signed [KfParW+RW:0] e_p;

  otf_kf_mul #(
      .AW(RW),
      .BW(18),
      .CW(17)
  ) u_kr (
      .clk(clk),
      .a  (r_s),
      .b  (18'(KfKr)),
      .c  (17'(1 << 15)),
      .p  (kr_p)
  );

  otf_kf_mul #(
      .AW(RW),
      .BW(18),
      .CW(17)
  ) u_krt (
      .clk(clk),
      .a  (rt_s),
      .b  (18'(KfKr)),
      .c  (17'(1 << 15)),
      .p  (krt_p)
  );

  otf_kf_mul #(
      .AW(KfParW),
      .BW(RW),
      .CW(2)
  ) u_e (
      .clk(clk),
      .a  (par0_q),
      .b  (dr_q),
      .c  (2'sd0),
      .p  (e_p)
  );

  // Form x = k r q/pT at the hit and at rT
  logic signed [QW-1:0] qh_d2;
  logic signed [QW-1:0] kr;
  logic signed [QW-1:0] krt;
  logic signed [QW+QW:0] x_p;
  logic signed [QW+QW:0] xt_p;
  logic signed [KfGainW-1:0] x_raw;
  logic signed [KfGainW-1:0] xt_raw;
  logic signed [XW-1:0] x;
  logic signed [XW-1:0] xt;
  logic x_flag;

  otf_delay #(
      .W(QW),
      .N(2)
  ) u_qh_d (
      .clk(clk),
      .d  (qh),
      .q  (qh_d2)
  );

  assign kr  = QW'(kr_p >>> 16);
  assign krt = QW'(krt_p >>> 16);

  otf_kf_mul #(
      .AW(QW),
      .BW(QW),
      .CW(16)
  ) u_x (
      .clk(clk),
      .a  (kr),
      .b  (qh_d2),
      .c  (16'(1 << 14)),
      .p  (x_p)
  );

  otf_kf_mul #(
      .AW(QW),
      .BW(QW),
      .CW(16)
  ) u_xt (
      .clk(clk),
      .a  (krt),
      .b  (qh_d2),
      .c  (16'(1 << 14)),
      .p  (xt_p)
  );

  assign x_raw  = KfGainW'(x_p >>> 15);
  assign xt_raw = KfGainW'(xt_p >>> 15);
  assign x      = XW'(kf_ssat(x_raw, XMax));
  assign xt     = XW'(kf_ssat(xt_raw, XMax));
  assign x_flag = (kf_ssat(x_raw, XMax) != x_raw) || (kf_ssat(xt_raw, XMax) != xt_raw);

  // Square x twice
  logic signed [2*XW:0] x2_p;
  /* verilator lint_off UNUSEDSIGNAL */ logic signed [2*XW:0] xt2_p; /* verilator lint_on UNUSEDSIGNAL */
  logic signed [XW-1:0] x2;
  logic signed [XW-1:0] xt2;

  otf_kf_mul #(
      .AW(XW),
      .BW(XW),
      .CW(18)
  ) u_x2 (
      .clk(clk),
      .a  (x),
      .b  (x),
      .c  (18'(1 << 16)),
      .p  (x2_p)
  );

  otf_kf_mul #(
      .AW(XW),
      .BW(XW),
      .CW(18)
  ) u_xt2 (
      .clk(clk),
      .a  (xt),
      .b  (xt),
      .c  (18'(1 << 16)),
      .p  (xt2_p)
  );

  assign x2  = XW'(x2_p >>> 17);
  assign xt2 = xt2_p[17+:XW];

  logic signed [ 2*XW:0] x4_p;
  logic signed [ 2*XW:0] xt4_p;
  logic signed [XW+18:0] x2g_p;
  logic signed [XW+18:0] xt2g_p;
  logic signed [XW+18:0] x2d_p;
  logic signed [XW+18:0] xt2d_p;
  logic signed [ XW-1:0] x4;
  logic signed [ XW-1:0] xt4;

  otf_kf_mul #(
      .AW(XW),
      .BW(XW),
      .CW(18)
  ) u_x4 (
      .clk(clk),
      .a  (x2),
      .b  (x2),
      .c  (18'(1 << 16)),
      .p  (x4_p)
  );

  otf_kf_mul #(
      .AW(XW),
      .BW(XW),
      .CW(18)
  ) u_xt4 (
      .clk(clk),
      .a  (xt2),
      .b  (xt2),
      .c  (18'(1 << 16)),
      .p  (xt4_p)
  );

  otf_kf_mul #(
      .AW(XW),
      .BW(18),
      .CW(18)
  ) u_x2g (
      .clk(clk),
      .a  (x2),
      .b  (18'(KfG1)),
      .c  (18'(1 << 16)),
      .p  (x2g_p)
  );

  otf_kf_mul #(
      .AW(XW),
      .BW(18),
      .CW(18)
  ) u_xt2g (
      .clk(clk),
      .a  (xt2),
      .b  (18'(KfG1)),
      .c  (18'(1 << 16)),
      .p  (xt2g_p)
  );

  otf_kf_mul #(
      .AW(XW),
      .BW(18),
      .CW(18)
  ) u_x2d (
      .clk(clk),
      .a  (x2),
      .b  (18'(KfD1)),
      .c  (18'(1 << 16)),
      .p  (x2d_p)
  );

  otf_kf_mul #(
      .AW(XW),
      .BW(18),
      .CW(18)
  ) u_xt2d (
      .clk(clk),
      .a  (xt2),
      .b  (18'(KfD1)),
      .c  (18'(1 << 16)),
      .p  (xt2d_p)
  );

  assign x4  = XW'(x4_p >>> 17);
  assign xt4 = XW'(xt4_p >>> 17);

  // Evaluate the asin series terms g and its derivative gp
  logic signed [XW+19:0] g_p;
  logic signed [XW+19:0] gt_p;
  logic signed [XW+19:0] gp_p;
  logic signed [XW+19:0] gpt_p;
  logic signed [ XW-1:0] g;
  logic signed [ XW-1:0] gt;
  logic signed [ XW-1:0] gp;
  logic signed [ XW-1:0] gpt;

  otf_kf_mul #(
      .AW(XW),
      .BW(18),
      .CW(XW + 19)
  ) u_g (
      .clk(clk),
      .a  (x4),
      .b  (18'(KfG2)),
      .c  (x2g_p),
      .p  (g_p)
  );

  otf_kf_mul #(
      .AW(XW),
      .BW(18),
      .CW(XW + 19)
  ) u_gt (
      .clk(clk),
      .a  (xt4),
      .b  (18'(KfG2)),
      .c  (xt2g_p),
      .p  (gt_p)
  );

  otf_kf_mul #(
      .AW(XW),
      .BW(18),
      .CW(XW + 19)
  ) u_gp (
      .clk(clk),
      .a  (x4),
      .b  (18'(KfD2)),
      .c  (x2d_p),
      .p  (gp_p)
  );

  otf_kf_mul #(
      .AW(XW),
      .BW(18),
      .CW(XW + 19)
  ) u_gpt (
      .clk(clk),
      .a  (xt4),
      .b  (18'(KfD2)),
      .c  (xt2d_p),
      .p  (gpt_p)
  );

  assign g   = XW'(g_p >>> 17);
  assign gt  = XW'(gt_p >>> 17);
  assign gp  = XW'(gp_p >>> 17);
  assign gpt = XW'(gpt_p >>> 17);

  // Scale the series terms by the radii
  logic signed [ RW-1:0] r_d10;
  logic signed [ RW-1:0] rt_d10;
  logic signed [RW+XW:0] rg_p;
  logic signed [RW+XW:0] rtgt_p;
  logic signed [RW+XW:0] rgp_p;
  logic signed [RW+XW:0] rtgpt_p;

  otf_delay #(
      .W(2 * RW),
      .N(10)
  ) u_radius_d (
      .clk(clk),
      .d  ({r_s, rt_s}),
      .q  ({r_d10, rt_d10})
  );

  otf_kf_mul #(
      .AW(RW),
      .BW(XW),
      .CW(2)
  ) u_rg (
      .clk(clk),
      .a  (r_d10),
      .b  (g),
      .c  (2'sd0),
      .p  (rg_p)
  );

  otf_kf_mul #(
      .AW(RW),
      .BW(XW),
      .CW(2)
  ) u_rtgt (
      .clk(clk),
      .a  (rt_d10),
      .b  (gt),
      .c  (2'sd0),
      .p  (rtgt_p)
  );

  otf_kf_mul #(
      .AW(RW),
      .BW(XW),
      .CW(2)
  ) u_rgp (
      .clk(clk),
      .a  (r_d10),
      .b  (gp),
      .c  (2'sd0),
      .p  (rgp_p)
  );

  otf_kf_mul #(
      .AW(RW),
      .BW(XW),
      .CW(2)
  ) u_rtgpt (
      .clk(clk),
      .a  (rt_d10),
      .b  (gpt),
      .c  (2'sd0),
      .p  (rtgpt_p)
  );

  // Form the arc length L, its derivative D and the correction term
  logic signed [RW-1:0] dr_d12;
  logic signed [KfGainW-1:0] eg;
  logic signed [KfGainW-1:0] ed;
  logic signed [KfGainW-1:0] corr_raw;
  logic signed [KfGainW-1:0] len_raw;
  logic signed [KfGainW-1:0] deriv_raw;
  logic x_flag_d12;
  logic signed [KfJacW-1:0] corr_q;
  logic signed [KfJacW-1:0] len_q;
  logic signed [KfJacW-1:0] deriv_q;
  logic arc_flag_q;

  otf_delay #(
      .W(RW),
      .N(11)
  ) u_dr_d (
      .clk(clk),
      .d  (dr_q),
      .q  (dr_d12)
  );

  otf_delay #(
      .W(1),
      .N(8)
  ) u_xflag_d (
      .clk(clk),
      .d  (x_flag),
      .q  (x_flag_d12)
  );

  assign eg        = KfGainW'(rg_p) - KfGainW'(rtgt_p);
  assign ed        = KfGainW'(rgp_p) - KfGainW'(rtgpt_p);
  assign corr_raw  = kf_rshr(eg, 12);
  assign len_raw   = kf_rshr((KfGainW'(dr_d12) <<< 17) + eg, 16);
  assign deriv_raw = kf_rshr((KfGainW'(dr_d12) <<< 17) + ed, 16);

  always_ff @(posedge clk) begin
    corr_q <= KfJacW'(kf_clamp(corr_raw, KfJacW));
    len_q <= KfJacW'(kf_clamp(len_raw, KfJacW));
    deriv_q <= KfJacW'(kf_clamp(deriv_raw, KfJacW));
    arc_flag_q <= x_flag_d12 || kf_over(
        corr_raw, KfJacW
    ) || kf_over(
        len_raw, KfJacW
    ) || kf_over(
        deriv_raw, KfJacW
    );
  end

  // Form the d0 lever and the d0 bend
  logic signed [KfJacW-1:0] lever_d15;
  logic signed [D0TermW-1:0] d0_term_d18;
  logic lever_flag_d18;

  otf_kf_lever #(
      .FIT_D0(FIT_D0),
      .XW    (XW)
  ) u_lever (
      .clk    (clk),
      .r      (r),
      .rt     (rt),
      .d0     (par[KfParMax-1]),
      .x2     (x2),
      .xt2    (xt2),
      .x4     (x4),
      .xt4    (xt4),
      .lever  (lever_d15),
      .d0_term(d0_term_d18),
      .sat    (lever_flag_d18)
  );

  assign lever = lever_d15;

  // Form the z slope in q/pT, which the export does not need
  logic slope_flag;

  if (SLOPE) begin : g_slope
    otf_kf_slope #(
        .XW(XW),
        .QW(QW)
    ) u_slope (
        .clk(clk),
        .r  (r),
        .rt (rt),
        .cot(par[2]),
        .kr (kr),
        .krt(krt),
        .x  (x),
        .xt (xt),
        .x2 (x2),
        .xt2(xt2),
        .h1 (h1),
        .sat(slope_flag)
    );
  end else begin : g_no_slope
    assign h1 = '0;
    assign slope_flag = 1'b0;
  end

  // Turn D into the phi Jacobian and form q/pT times L and cot(theta) times L
  kf_par_t par0_d13;
  kf_par_t par1_d18;
  kf_par_t par2_d13;
  kf_par_t par3_d15;
  logic signed [PhiW-1:0] phi_d18;
  logic signed [ZW-1:0] z_d15;
  logic signed [KfParW+RW:0] e_d13;
  logic signed [KfJacW+18:0] h0_p;
  logic signed [BendCW:0] bend_p;
  logic signed [KfParW+KfJacW:0] zc_p;
  logic signed [KfGainW-1:0] h0_raw;
  logic signed [KfGainW-1:0] bend_raw;
  logic signed [KfGainW-1:0] rz_raw;
  logic signed [KfJacW-1:0] len_d15;
  logic arc_flag_d15;

  otf_delay #(
      .W(2 * KfParW),
      .N(13)
  ) u_par02_d (
      .clk(clk),
      .d  ({par[0], par[2]}),
      .q  ({par0_d13, par2_d13})
  );

  otf_delay #(
      .W(KfParW + ZW),
      .N(15)
  ) u_par3_d (
      .clk(clk),
      .d  ({par[3], z}),
      .q  ({par3_d15, z_d15})
  );

  otf_delay #(
      .W(KfParW + PhiW),
      .N(18)
  ) u_par1_d (
      .clk(clk),
      .d  ({par[1], phi}),
      .q  ({par1_d18, phi_d18})
  );

  otf_delay #(
      .W(KfParW + RW + 1),
      .N(10)
  ) u_e_d (
      .clk(clk),
      .d  (e_p),
      .q  (e_d13)
  );

  otf_kf_mul #(
      .AW(KfJacW),
      .BW(18),
      .CW(18)
  ) u_h0 (
      .clk(clk),
      .a  (deriv_q),
      .b  (-18'(KfKba)),
      .c  (18'(1 << 16)),
      .p  (h0_p)
  );

  otf_kf_mul #(
      .AW(KfParW),
      .BW(KfJacW),
      .CW(BendCW)
  ) u_bend (
      .clk(clk),
      .a  (par0_d13),
      .b  (corr_q),
      .c  ((BendCW'(e_d13) <<< 5) + BendCW'(1 << 20)),
      .p  (bend_p)
  );

  otf_kf_mul #(
      .AW(KfParW),
      .BW(KfJacW),
      .CW(16)
  ) u_zc (
      .clk(clk),
      .a  (par2_d13),
      .b  (len_q),
      .c  (16'(1 << 14)),
      .p  (zc_p)
  );

  otf_delay #(
      .W(KfJacW + 1),
      .N(2)
  ) u_len_d (
      .clk(clk),
      .d  ({len_q, arc_flag_q}),
      .q  ({len_d15, arc_flag_d15})
  );

  assign h0_raw   = KfGainW'(h0_p >>> 17);
  assign bend_raw = KfGainW'(bend_p >>> 21);
  assign rz_raw   = (KfGainW'(z_d15) <<< 8) - KfGainW'(par3_d15) - KfGainW'(zc_p >>> 15);
  assign h0       = KfJacW'(kf_clamp(h0_raw, KfJacW));
  assign len      = len_d15;

  // Register the bend term and the z residual
  logic signed [KfParW-1:0] bend_q;
  logic signed [KfResW-1:0] rz_q;
  logic flag_q16;

  always_ff @(posedge clk) begin
    bend_q <= KfParW'(kf_clamp(bend_raw, KfParW));
    rz_q <= KfResW'(kf_clamp(rz_raw, KfResW));
    flag_q16 <= arc_flag_d15 || slope_flag || kf_over(
        h0_raw, KfJacW
    ) || kf_over(
        bend_raw, KfParW
    ) || kf_over(
        rz_raw, KfResW
    );
  end

  // Bend phi and form the phi residual
  logic signed [KfParW+18:0] pt_p;
  logic signed [KfGainW-1:0] rp_raw;
  logic signed [KfResW-1:0] rz_d19;
  logic flag_d18;

  otf_kf_mul #(
      .AW(KfParW),
      .BW(18),
      .CW(16)
  ) u_pt (
      .clk(clk),
      .a  (bend_q),
      .b  (18'(KfKba)),
      .c  (16'(1 << 14)),
      .p  (pt_p)
  );

  otf_delay #(
      .W(KfResW),
      .N(3)
  ) u_rz_d (
      .clk(clk),
      .d  (rz_q),
      .q  (rz_d19)
  );

  otf_delay #(
      .W(1),
      .N(2)
  ) u_flag_d (
      .clk(clk),
      .d  (flag_q16),
      .q  (flag_d18)
  );

  assign rp_raw = (KfGainW'(phi_d18) <<< 9) - KfGainW'(par1_d18) + KfGainW'(pt_p >>> 15)
      - KfGainW'(d0_term_d18);

  always_ff @(posedge clk) begin
    rp  <= KfResW'(kf_clamp(rp_raw, KfResW));
    sat <= flag_d18 || lever_flag_d18 || kf_over(rp_raw, KfResW);
  end

  assign rz = rz_d19;

endmodule
