// Ranking total of one layer

module otf_refit_layer
  import otf_pkg::*;
  import otf_refit_pkg::*;
#(
    parameter bit FIT_D0 = 1'b1
) (
    input  logic                          clk,
    // Cycle 1
    input  logic        [    RadiusW-1:0] r,
    input  logic signed [  RefitJacW-1:0] qh,
    // Cycle 12
    input  logic signed [           39:0] rt_lever,
    // Cycle 13
    input  logic signed [           39:0] rt_g,
    input  logic signed [           39:0] rt_gp,
    input  logic signed [    RefitRW-1:0] dr,
    // Cycle 14
    input  logic signed [     KfParW-1:0] p0,
    input  logic signed [     KfParW-1:0] p2,
    input  logic signed [     KfCovW-1:0] cov22,
    input  logic signed [     KfCovW-1:0] cov23,
    input  logic signed [     KfCovW-1:0] cov33,
    input  logic signed [     KfParW-1:0] p4,
    // Cycle 16
    input  logic signed [     KfParW-1:0] p1,
    input  logic signed [     KfParW-1:0] p3,
    input  logic signed [     KfCovW-1:0] cov00,
    input  logic signed [     KfCovW-1:0] cov01,
    input  logic signed [     KfCovW-1:0] cov11,
    input  logic signed [     KfCovW-1:0] cov04,
    input  logic signed [     KfCovW-1:0] cov14,
    input  logic signed [     KfCovW-1:0] cov44,
    input  logic signed [       PhiW-1:0] phi,
    input  logic signed [         ZW-1:0] z,
    input  logic        [  RefitVarW-1:0] var_rphi,
    input  logic        [  RefitVarW-1:0] var_z,
    // Cycle 31
    output logic        [RefitTotalW-1:0] total
);

  localparam int unsigned JW = RefitJacW;
  localparam int unsigned EgW = 40;
  localparam int unsigned RvW = RefitRvarW;

  // Terms at the hit radius
  logic signed [EgW-1:0] lever_p;
  logic signed [EgW-1:0] rg_p;
  logic signed [EgW-1:0] rgp_p;

  otf_refit_terms #(
      .FIT_D0     (FIT_D0),
      .ROUND_LEVER(1'b1)
  ) u_terms (
      .clk   (clk),
      .radius(r),
      .qh    (qh),
      .lever (lever_p),
      .rg    (rg_p),
      .rgp   (rgp_p)
  );

  // Lever of d0, cycle 14
  logic signed [JW-1:0] lever;
  logic signed [JW-1:0] lever_d2;

  if (FIT_D0) begin : g_lever
    logic signed [EgW-1:0] lever_pre_q;

    always_ff @(posedge clk) begin
      lever_pre_q <= lever_p - rt_lever;
      lever <= JW'(refit_clamp(64'(lever_pre_q >>> 17), JW));
    end
  end else begin : g_no_lever
    // Leave the lever inputs unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_lever;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_lever = ^{rt_lever, lever_p};
    assign lever = '0;
  end

  otf_delay #(
      .W(JW),
      .N(2)
  ) u_lever_delay (
      .clk(clk),
      .d  (lever),
      .q  (lever_d2)
  );

  // Arc length and its derivative, cycle 13
  logic signed [EgW-1:0] corr_pre_q;
  logic signed [EgW-1:0] len_pre_q;
  logic signed [EgW-1:0] der_pre_q;
  logic signed [RefitRW-1:0] dr_q;

  always_ff @(posedge clk) begin
    logic signed [EgW-1:0] eg;
    logic signed [EgW-1:0] ed;
    logic signed [EgW-1:0] dr_wide;
    eg = rg_p - rt_g;
    ed = rgp_p - rt_gp;
    dr_wide = EgW'(dr) <<< 17;
    corr_pre_q <= eg + EgW'(1 << 11);
    len_pre_q <= dr_wide + eg + EgW'(1 << 15);
    der_pre_q <= dr_wide + ed + EgW'(1 << 15);
    dr_q <= dr;
  end

  // Jacobian, bending and the z residual, cycle 14
  logic signed [JW-1:0] corr;
  logic signed [JW-1:0] len;
  logic signed [JW-1:0] der;
  logic signed [  39:0] h0_p;
  logic signed [  49:0] m_p;
  logic signed [  45:0] p2l_p;
  logic signed [  45:0] p4w_p;

  assign corr = JW'(refit_clamp(64'(corr_pre_q >>> 12), JW));
  assign len  = JW'(refit_clamp(64'(len_pre_q >>> 16), JW));
  assign der  = JW'(refit_clamp(64'(der_pre_q >>> 16), JW));

  otf_refit_mul #(
      .AW(JW),
      .BW(18),
      .EW(18),
      .PW(40)
  ) u_h0 (
      .clk(clk),
      .a  (der),
      .b  (-18'(RefitKba)),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (18'(1 << 16)),
      .p  (h0_p)
  );

  otf_refit_mul #(
      .AW(KfParW),
      .BW(RefitRW + 5),
      .CW(KfParW),
      .DW(JW),
      .EW(22),
      .PW(50)
  ) u_m (
      .clk(clk),
      .a  (p0),
      .b  ({dr_q, 5'b0}),
      .c  (p0),
      .d  (corr),
      .e  (22'(1 << 20)),
      .p  (m_p)
  );

  otf_refit_mul #(
      .AW(KfParW),
      .BW(JW),
      .EW(16),
      .PW(46)
  ) u_p2l (
      .clk(clk),
      .a  (p2),
      .b  (len),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (16'(1 << 14)),
      .p  (p2l_p)
  );

  otf_refit_mul #(
      .AW(KfParW),
      .BW(JW),
      .EW(16),
      .PW(46)
  ) u_p4w (
      .clk(clk),
      .a  (p4),
      .b  (lever),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (16'(1 << 14)),
      .p  (p4w_p)
  );

  // Residual variance of the z view, cycle 19
  logic [RvW-1:0] rvar_z;
  logic [RvW-1:0] rvar_z_d;

  otf_refit_view #(
      .LEVER(1'b0)
  ) u_view_z (
      .clk       (clk),
      .jac       (len),
      .lever     ('0),
      .cov_aa    (cov22),
      .cov_ab    (cov23),
      .cov_bb    (cov33),
      .cov_ad    ('0),
      .cov_bd    ('0),
      .cov_dd    ('0),
      .var_scaled(RvW'(var_z)),
      .var_floor ((var_z >> 4) == '0 ? RvW'(1) : RvW'(var_z >> 4)),
      .rvar      (rvar_z)
  );

  otf_delay #(
      .W(RvW),
      .N(2)
  ) u_rvar_z_delay (
      .clk(clk),
      .d  (rvar_z),
      .q  (rvar_z_d)
  );

  // Phi residual, cycle 16
  logic signed [JW-1:0] h0;
  logic signed [KfParW-1:0] bend;
  logic signed [47:0] rp_p;
  logic signed [31:0] rz_pre_q;

  assign h0   = JW'(refit_clamp(64'(h0_p >>> 17), JW));
  assign bend = KfParW'(refit_clamp(64'(m_p >>> 21), KfParW));

  otf_refit_mul #(
      .AW(KfParW),
      .BW(18),
      .EW(46),
      .PW(48)
  ) u_rp (
      .clk(clk),
      .a  (bend),
      .b  (18'(RefitKba)),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  ((((46'(phi) <<< 9) - 46'(p1) - (p4w_p >>> 15)) <<< 15) + 46'(1 << 14)),
      .p  (rp_p)
  );

  always_ff @(posedge clk) begin
    rz_pre_q <= (32'(z) <<< 8) - 32'(p3) - 32'(p2l_p >>> 15);
  end

  // Residual variance of the phi view, cycle 21
  logic [RefitVarW-1:0] var_rphi_d2;
  logic [RvW-1:0] rvar_rphi;

  otf_delay #(
      .W(RefitVarW),
      .N(2)
  ) u_var_rphi_delay (
      .clk(clk),
      .d  (var_rphi),
      .q  (var_rphi_d2)
  );

  otf_refit_view #(
      .LEVER(FIT_D0)
  ) u_view_rphi (
      .clk       (clk),
      .jac       (h0),
      .lever     (lever_d2),
      .cov_aa    (cov00),
      .cov_ab    (cov01),
      .cov_bb    (cov11),
      .cov_ad    (cov04),
      .cov_bd    (cov14),
      .cov_dd    (cov44),
      .var_scaled(RvW'(var_rphi_d2) << 5),
      .var_floor ((var_rphi_d2 == '0) ? RvW'(1) : RvW'(var_rphi_d2) << 1),
      .rvar      (rvar_rphi)
  );

  // Clamp the residuals, cycle 17 for z and 19 for phi
  logic signed [RefitResW-1:0] rz_q;
  logic signed [RefitResW-1:0] rz_d;
  logic signed [RefitResW-1:0] rp_q;
  logic signed [RefitResW-1:0] rp_d;

  always_ff @(posedge clk) begin
    rz_q <= RefitResW'(refit_clamp(64'(rz_pre_q), RefitResW));
    rp_q <= RefitResW'(refit_clamp(64'(rp_p >>> 15), RefitResW));
  end

  otf_delay #(
      .W(RefitResW),
      .N(3)
  ) u_rz_delay (
      .clk(clk),
      .d  (rz_q),
      .q  (rz_d)
  );

  otf_delay #(
      .W(RefitResW),
      .N(2)
  ) u_rp_delay (
      .clk(clk),
      .d  (rp_q),
      .q  (rp_d)
  );

  // Contributions from cycle 21, total in cycle 31
  logic [RefitScoreW-1:0] score_rphi;
  logic [RefitScoreW-1:0] score_z;

  otf_refit_contrib #(
      .SHIFT(RefitShiftPhi)
  ) u_contrib_rphi (
      .clk  (clk),
      .res  (rp_d),
      .rvar (rvar_rphi),
      .score(score_rphi)
  );

  otf_refit_contrib #(
      .SHIFT(RefitShiftZ)
  ) u_contrib_z (
      .clk  (clk),
      .res  (rz_d),
      .rvar (rvar_z_d),
      .score(score_z)
  );

  always_ff @(posedge clk) begin
    total <= RefitTotalW'(score_rphi) + RefitTotalW'(score_z);
  end

endmodule
