// Kalman worker

module otf_kfupd
  import otf_pkg::*;
  import otf_kf_pkg::*;
#(
    parameter bit FIT_D0 = 1'b0
) (
    input logic            clk,
    input logic            rst_n,
          otf_cfg_if.unit  cfg,
          otf_kf_if.worker kf
);

  localparam int unsigned NP = FIT_D0 ? KfParMax : KfParBase;

  // Stage numbers, counted from the request cycle
  localparam int unsigned StPred = 1;
  localparam int unsigned StInnov = StPred + KfPredHLat;
  localparam int unsigned StRes = StPred + KfPredResLat;
  localparam int unsigned StU = StInnov + KfInnovULat;
  localparam int unsigned StUHeld = StU + 1;
  localparam int unsigned StInv = StInnov + KfInnovSLat;
  localparam int unsigned StGain = StInv + KfInvLat;
  localparam int unsigned StApply = StGain + KfGainLat;
  localparam int unsigned StChi2 = StGain;
  localparam int unsigned StOut = StApply + KfApplyLat;
  localparam int unsigned StVar = 10;

  if (StOut != KfLatency) begin : g_latency_check
    $error("otf_kfupd: stage plan gives %0d cycles, KfLatency is %0d", StOut, KfLatency);
  end

  // Valid and tag pipeline
  logic [KfLatency:1] valid_q;
  logic [ KfTagW-1:0] tag_out;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[KfLatency-1:1], kf.req_valid};
  end

  otf_delay #(
      .W(KfTagW),
      .N(KfLatency)
  ) u_tag_d (
      .clk(clk),
      .d  (kf.req.tag),
      .q  (tag_out)
  );

  // Capture the request and the bank values it needs
  logic [LayerW-1:0] layer_c;
  logic [3:0] bucket_c;
  logic [3:0] polar_c;
  logic [KfParW-1:0] qopt_mag;
  logic [KfParW-1:0] cot_mag;
  kf_state_t state_q;
  gpos_t hit_q;
  logic [RadiusW-1:0] rt_q;
  logic bank_q;
  logic [LayerW-1:0] layer_q;
  logic [3:0] bucket_q;
  logic [3:0] polar_q;

  assign layer_c  = (kf.req.layer > LayerW'(NumLayers - 1)) ? LayerW'(NumLayers - 1) : kf.req.layer;
  assign qopt_mag = kf.req.state.par[0][KfParW-1] ? -kf.req.state.par[0] : kf.req.state.par[0];
  assign bucket_c = ((qopt_mag >> 20) > 15) ? 4'd15 : 4'(qopt_mag >> 20);
  assign cot_mag  = kf.req.state.par[2][KfParW-1] ? -kf.req.state.par[2] : kf.req.state.par[2];
  assign polar_c  = ((cot_mag >> 20) > 15) ? 4'd15 : 4'(cot_mag >> 20);

  always_ff @(posedge clk) begin
    state_q  <= kf.req.state;
    hit_q    <= kf.req.hit;
    rt_q     <= cfg.bank[kf.req.bank].ref_radius;
    bank_q   <= kf.req.bank;
    layer_q  <= layer_c;
    bucket_q <= bucket_c;
    polar_q  <= polar_c;
  end

  // Scale the scattering by q/pT within its bucket and by the polar angle
  localparam int unsigned QsW = 17;
  localparam int unsigned ScaleW = 18;
  localparam int unsigned MsPW = MsW + ScaleW + 2;
  localparam int unsigned VarMax = (1 << KfVarW) - 1;

  logic [QsW-1:0] qs_c;
  logic [QsW-1:0] qs_q;
  logic [ScaleW-1:0] bucket_scales[16];
  logic [ScaleW-1:0] bucket_scale;

  for (genvar b = 0; b < 16; b++) begin : g_bucket_scale
    assign bucket_scales[b] = ScaleW'(kf_bucket_scale(4'(b)));
  end

  assign qs_c = ((qopt_mag >> 9) > KfParW'((1 << QsW) - 1)) ? QsW'((1 << QsW) - 1) : QsW'(qopt_mag >> 9);
  assign bucket_scale = bucket_scales[bucket_q];

  always_ff @(posedge clk) begin
    qs_q <= qs_c;
  end

  logic signed [QsW+ScaleW+1:0] ratio_p;
  logic signed [ScaleW-1:0] ratio;
  logic signed [2*ScaleW:0] square_p;
  logic signed [ScaleW-1:0] square;

  otf_kf_mul #(
      .AW(QsW + 1),
      .BW(ScaleW),
      .CW(13)
  ) u_ratio (
      .clk(clk),
      .a  ($signed({1'b0, qs_q})),
      .b  (bucket_scale),
      .c  (13'(1 << 11)),
      .p  (ratio_p)
  );

  assign ratio = ScaleW'(ratio_p >>> 12);

  otf_kf_mul #(
      .AW(ScaleW),
      .BW(ScaleW),
      .CW(19)
  ) u_square (
      .clk(clk),
      .a  (ratio),
      .b  (ratio),
      .c  (19'(1 << 17)),
      .p  (square_p)
  );

  assign square = ScaleW'(square_p >>> 18);

  logic [3:0] polar_d4;
  logic [KfFactorW-1:0] factor_rphi;
  logic [KfFactorW-1:0] factor_z;
  logic signed [ScaleW+KfFactorW+1:0] scale_rphi_p;
  logic signed [ScaleW+KfFactorW+1:0] scale_z_p;
  logic signed [ScaleW-1:0] scale_rphi;
  logic signed [ScaleW-1:0] scale_z;

  otf_delay #(
      .W(4),
      .N(4)
  ) u_polar_d (
      .clk(clk),
      .d  (polar_q),
      .q  (polar_d4)
  );

  otf_kf_theta_rom u_theta_rom (
      .bucket(polar_d4),
      .rphi  (factor_rphi),
      .z     (factor_z)
  );

  otf_kf_mul #(
      .AW(ScaleW),
      .BW(KfFactorW + 1),
      .CW(11)
  ) u_scale_rphi (
      .clk(clk),
      .a  (square),
      .b  ($signed({1'b0, factor_rphi})),
      .c  (11'(1 << 9)),
      .p  (scale_rphi_p)
  );

  otf_kf_mul #(
      .AW(ScaleW),
      .BW(KfFactorW + 1),
      .CW(11)
  ) u_scale_z (
      .clk(clk),
      .a  (square),
      .b  ($signed({1'b0, factor_z})),
      .c  (11'(1 << 9)),
      .p  (scale_z_p)
  );

  assign scale_rphi = ScaleW'(scale_rphi_p >>> 10);
  assign scale_z    = ScaleW'(scale_z_p >>> 10);

  // Look up the variances of the layer
  logic [MsW-1:0] hit_rphi_q;
  logic [MsW-1:0] hit_z_q;
  logic [MsW-1:0] ms_rphi_q;
  logic [MsW-1:0] ms_z_q;
  logic [MsW-1:0] ms_rphi_d7;
  logic [MsW-1:0] ms_z_d7;
  logic [MsW-1:0] hit_rphi_d9;
  logic [MsW-1:0] hit_z_d9;

  always_ff @(posedge clk) begin
    hit_rphi_q <= cfg.bank[bank_q].hit_var_rphi[layer_q];
    hit_z_q    <= cfg.bank[bank_q].hit_var_z[layer_q];
    ms_rphi_q  <= cfg.bank[bank_q].ms_rphi[layer_q][bucket_q];
    ms_z_q     <= cfg.bank[bank_q].ms_z[layer_q][bucket_q];
  end

  otf_delay #(
      .W(2 * MsW),
      .N(5)
  ) u_ms_d (
      .clk(clk),
      .d  ({ms_rphi_q, ms_z_q}),
      .q  ({ms_rphi_d7, ms_z_d7})
  );

  otf_delay #(
      .W(2 * MsW),
      .N(7)
  ) u_hit_var_d (
      .clk(clk),
      .d  ({hit_rphi_q, hit_z_q}),
      .q  ({hit_rphi_d9, hit_z_d9})
  );

  logic signed [MsPW-1:0] ms_rphi_p;
  logic signed [MsPW-1:0] ms_z_p;

  otf_kf_mul #(
      .AW(MsW + 1),
      .BW(ScaleW),
      .CW(9)
  ) u_ms_rphi (
      .clk(clk),
      .a  ($signed({1'b0, ms_rphi_d7})),
      .b  (scale_rphi),
      .c  (9'(1 << 7)),
      .p  (ms_rphi_p)
  );

  otf_kf_mul #(
      .AW(MsW + 1),
      .BW(ScaleW),
      .CW(9)
  ) u_ms_z (
      .clk(clk),
      .a  ($signed({1'b0, ms_z_d7})),
      .b  (scale_z),
      .c  (9'(1 << 7)),
      .p  (ms_z_p)
  );

  // Add the hit variance and clamp to the variance width
  logic [KfVarW-1:0] v0_q;
  logic [KfVarW-1:0] v1_q;
  logic [  MsPW-1:0] v0_sum;
  logic [  MsPW-1:0] v1_sum;

  assign v0_sum = MsPW'(hit_rphi_d9) + MsPW'(ms_rphi_p >>> 8);
  assign v1_sum = MsPW'(hit_z_d9) + MsPW'(ms_z_p >>> 8);

  always_ff @(posedge clk) begin
    v0_q <= (v0_sum > MsPW'(VarMax)) ? KfVarW'(VarMax) : KfVarW'(v0_sum);
    v1_q <= (v1_sum > MsPW'(VarMax)) ? KfVarW'(VarMax) : KfVarW'(v1_sum);
  end

  // Predict the hit
  logic signed [KfJacW-1:0] h0;
  logic signed [KfJacW-1:0] len;
  logic signed [KfJacW-1:0] lever;
  logic signed [KfJacW-1:0] h1;
  logic signed [KfResW-1:0] rp;
  logic signed [KfResW-1:0] rz;
  logic pred_sat;

  otf_kf_predict #(
      .FIT_D0(FIT_D0)
  ) u_predict (
      .clk  (clk),
      .par  (state_q.par),
      .r    (hit_q.r),
      .rt   (rt_q),
      .phi  (hit_q.phi),
      .z    (hit_q.z),
      .h0   (h0),
      .len  (len),
      .lever(lever),
      .h1   (h1),
      .rp   (rp),
      .rz   (rz),
      .sat  (pred_sat)
  );

  // Form U and S
  kf_cov_t [KfCovMax-1:0] cov_innov;
  logic [KfVarW-1:0] v0_innov;
  logic [KfVarW-1:0] v1_innov;
  logic signed [KfUW-1:0] u00;
  logic signed [KfUW-1:0] u[NP][KfMeasW];
  logic innov_fine;
  logic prior;
  logic signed [KfSW-1:0] s00;
  logic signed [KfSW-1:0] s01;
  logic signed [KfSW-1:0] s11;
  logic signed [KfExpW-1:0] s_e0;
  logic signed [KfExpW-1:0] s_e1;
  logic innov_sat;

  otf_hold #(
      .W($bits(cov_innov)),
      .N(StInnov - 1)
  ) u_cov_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (state_q.cov),
      .q    (cov_innov)
  );

  otf_delay #(
      .W(2 * KfVarW),
      .N(StInnov - StVar)
  ) u_var_d (
      .clk(clk),
      .d  ({v0_q, v1_q}),
      .q  ({v0_innov, v1_innov})
  );

  otf_kf_innov #(
      .NP(NP)
  ) u_innov (
      .clk(clk),
      .h0   (h0),
      .len  (len),
      .lever(lever),
      .h1   (h1),
      .cov  (cov_innov),
      .v0 (v0_innov),
      .v1 (v1_innov),
      .u00 (u00),
      .u   (u),
      .fine(innov_fine),
      .s00(s00),
      .s01(s01),
      .s11(s11),
      .e0 (s_e0),
      .e1 (s_e1),
      .sat(innov_sat)
  );

  // Mark updates whose S exceeds V by 2^KfWideRatio, which take a reduced inverse and directed rounding
  localparam int unsigned CmpW = KfSW + KfWideRatio + 2 * KfFineZ + 6;

  logic [KfVarW-1:0] v0_inv;
  logic [KfVarW-1:0] v1_inv;
  logic prior_inv;
  logic wide_q;
  logic wide_apply;

  otf_delay #(
      .W(2 * KfVarW),
      .N(StInv - StInnov)
  ) u_var_inv_d (
      .clk(clk),
      .d  ({v0_innov, v1_innov}),
      .q  ({v0_inv, v1_inv})
  );

  otf_delay #(
      .W(1),
      .N(StInv - 2)
  ) u_prior_inv_d (
      .clk(clk),
      .d  (prior),
      .q  (prior_inv)
  );

  always_ff @(posedge clk) begin
    wide_q <= (CmpW'(s00) >= (CmpW'(v0_inv) << (KfWideRatio + 5)))
        || (!prior_inv && CmpW'(s11) >= (CmpW'(v1_inv) << (KfWideRatio + (innov_fine ? 2 * KfFineZ : 0))));
  end

  otf_delay #(
      .W(1),
      .N(StApply - StInv - 1)
  ) u_wide_d (
      .clk(clk),
      .d  (wide_q),
      .q  (wide_apply)
  );

  // Invert S
  logic signed [KfMantW-1:0] inv00;
  logic signed [KfMantW-1:0] inv01;
  logic signed [KfMantW-1:0] inv11;
  logic signed [KfExpW-1:0] e0;
  logic signed [KfExpW-1:0] e1;
  logic [KfExpW-1:0] n;
  logic inv_sat;

  otf_kf_inverse u_inverse (
      .clk   (clk),
      .s00   (s00),
      .s01   (s01),
      .s11   (s11),
      .scale0(s_e0),
      .scale1(s_e1),
      .shrink(wide_q),
      .inv00 (inv00),
      .inv01 (inv01),
      .inv11 (inv11),
      .e0    (e0),
      .e1    (e1),
      .n     (n),
      .sat   (inv_sat)
  );

  // Hold U until the gain
  logic [NP-1:0][KfMeasW-1:0][KfUW-1:0] u_flat;
  logic [NP-1:0][KfMeasW-1:0][KfUW-1:0] u_gain_flat;
  logic signed [KfUW-1:0] gain_u[NP][KfMeasW];

  for (genvar i = 0; i < NP; i++) begin : g_u
    for (genvar k = 0; k < KfMeasW; k++) begin : g_meas
      assign u_flat[i][k] = u[i][k];
      assign gain_u[i][k] = u_gain_flat[i][k];
    end
  end

  otf_hold #(
      .W($bits(u_flat)),
      .N(StGain - StUHeld)
  ) u_u_gain_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (u_flat),
      .q    (u_gain_flat)
  );

  // The residuals and the r-z identities see S without the finer z column
  logic fine_gain;
  logic signed [KfExpW-1:0] e1_res;

  otf_delay #(
      .W(1),
      .N(StGain - StInv)
  ) u_fine_gain_d (
      .clk(clk),
      .d  (innov_fine),
      .q  (fine_gain)
  );

  assign e1_res = fine_gain ? e1 - KfExpW'(KfFineZ) : e1;

  // Compute the gain mantissas
  logic signed [KfKapW-1:0] kap[NP][KfMeasW];
  logic [KfExpW-1:0] f[NP][KfMeasW];
  logic signed [KfUW-1:0] wide[NP][KfMeasW];
  logic [KfExpW-1:0] fw[NP][KfMeasW];
  logic signed [KfKapW-1:0] um[NP][KfMeasW];
  logic [KfExpW-1:0] gu[NP][KfMeasW];

  otf_kf_gain #(
      .NP(NP)
  ) u_gain (
      .clk  (clk),
      .u    (gain_u),
      .inv00(inv00),
      .inv01(inv01),
      .inv11(inv11),
      .e0   (e0),
      .e1   (e1),
      .kap  (kap),
      .f    (f),
      .wide (wide),
      .fw   (fw),
      .um   (um),
      .gu   (gu)
  );

  // Update the state and the covariance
  logic [KfExpW-1:0] n_apply;
  logic signed [KfExpW-1:0] e0_apply;
  logic signed [KfExpW-1:0] e1_apply;
  logic signed [KfExpW-1:0] e1_res_apply;
  logic signed [KfResW-1:0] rp_gain;
  logic signed [KfResW-1:0] rz_gain;
  logic signed [KfResW-1:0] rp_apply;
  logic signed [KfResW-1:0] rz_apply;
  kf_par_t [KfParMax-1:0] par_apply;
  kf_cov_t [KfCovMax-1:0] cov_apply;
  kf_par_t [KfParMax-1:0] par_out;
  kf_cov_t [KfCovMax-1:0] cov_out;
  logic apply_sat;
  logic apply_sat_rz;
  logic cross_out;

  otf_delay #(
      .W(4 * KfExpW),
      .N(StApply - StGain)
  ) u_exp_d (
      .clk(clk),
      .d  ({n, e0, e1, e1_res}),
      .q  ({n_apply, e0_apply, e1_apply, e1_res_apply})
  );

  otf_delay #(
      .W(2 * KfResW),
      .N(StGain - StRes)
  ) u_res_gain_d (
      .clk(clk),
      .d  ({rp, rz}),
      .q  ({rp_gain, rz_gain})
  );

  otf_delay #(
      .W(2 * KfResW),
      .N(StApply - StGain)
  ) u_res_apply_d (
      .clk(clk),
      .d  ({rp_gain, rz_gain}),
      .q  ({rp_apply, rz_apply})
  );

  otf_hold #(
      .W($bits(par_apply) + $bits(cov_apply)),
      .N(StApply - 1)
  ) u_state_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({state_q.par, state_q.cov}),
      .q    ({par_apply, cov_apply})
  );

  otf_kf_apply #(
      .NP(NP)
  ) u_apply (
      .clk       (clk),
      .kap       (kap),
      .f         (f),
      .wide      (wide),
      .fw        (fw),
      .um        (um),
      .gu        (gu),
      .n         (n_apply),
      .e0        (e0_apply),
      .e1        (e1_apply),
      .e1_res    (e1_res_apply),
      .wide_ratio(wide_apply),
      .rp        (rp_apply),
      .rz        (rz_apply),
      .par       (par_apply),
      .cov       (cov_apply),
      .par_out   (par_out),
      .cov_out   (cov_out),
      .sat       (apply_sat),
      .sat_rz    (apply_sat_rz),
      .cross_cov (cross_out)
  );

  // Take the r-z block from the identities in the prior regime
  kf_cov_t p22_minor;
  kf_cov_t p23_minor;
  kf_cov_t p33_minor;
  logic [KfMinorMantW-1:0] minor_mant_out;
  logic [KfMinorExpW-1:0] minor_exp_out;
  logic prior_out;
  logic minor_sat;

  otf_kf_minor #(
      .NP    (NP),
      .VarLat(StVar - 1),
      .LenLat(StInnov - 1),
      .ULat  (StU - 1),
      .SLat  (StInv - 1),
      .InvLat(StGain - 1),
      .OutLat(StOut - 1)
  ) u_minor (
      .clk           (clk),
      .cov           (state_q.cov),
      .minor_mant    (state_q.minor_mant),
      .minor_exp     (state_q.minor_exp),
      .v1            (v1_q),
      .lever_z       (len),
      .h1            (h1),
      .u00           (u00),
      .s00           (s00),
      .inv11         (inv11),
      .n             (n),
      .e1            (e1_res),
      .prior         (prior),
      .prior_res     (prior_out),
      .p22_out       (p22_minor),
      .p23_out       (p23_minor),
      .p33_out       (p33_minor),
      .minor_mant_out(minor_mant_out),
      .minor_exp_out (minor_exp_out),
      .sat           (minor_sat)
  );

  // Compute the chi-square increments
  logic [Chi2W-1:0] chi2_rphi_chi2;
  logic [Chi2W-1:0] chi2_rz_chi2;
  logic [Chi2W-1:0] dchi2_rphi;
  logic [Chi2W-1:0] dchi2_rz;
  logic [Chi2W-1:0] chi2_rphi_new;
  logic [Chi2W-1:0] chi2_rz_new;
  logic [Chi2W-1:0] dchi2_rphi_out;
  logic [Chi2W-1:0] dchi2_rz_out;
  logic [Chi2W-1:0] chi2_rphi_out;
  logic [Chi2W-1:0] chi2_rz_out;

  localparam logic signed [KfCovW-1:0] CotPriorVar = KfCovW'(1 << 20);
  logic rz_prior_chi2;

  otf_delay #(
      .W(2 * Chi2W + 1),
      .N(StChi2 - 1)
  ) u_chi2_in_d (
      .clk(clk),
      .d  ({state_q.chi2_rphi, state_q.chi2_rz, $signed(state_q.cov[kf_tri(2, 2)]) >= CotPriorVar}),
      .q  ({chi2_rphi_chi2, chi2_rz_chi2, rz_prior_chi2})
  );

  // The pulls are formed ahead of the inverse, so the residuals and exponents come early
  logic signed [KfResW-1:0] rp_pull;
  logic signed [KfResW-1:0] rz_pull;
  logic signed [KfExpW-1:0] e0_pull;
  logic signed [KfExpW-1:0] e1_pull;

  otf_delay #(
      .W(2 * KfResW),
      .N(StChi2 - KfPullLead - StRes)
  ) u_res_pull_d (
      .clk(clk),
      .d  ({rp, rz}),
      .q  ({rp_pull, rz_pull})
  );

  logic signed [KfExpW-1:0] s_e1_res;

  assign s_e1_res = innov_fine ? s_e1 - KfExpW'(KfFineZ) : s_e1;

  otf_delay #(
      .W(2 * KfExpW),
      .N(StChi2 - KfPullLead - StInv)
  ) u_exp_pull_d (
      .clk(clk),
      .d  ({s_e0, s_e1_res}),
      .q  ({e0_pull, e1_pull})
  );

  otf_kf_chi2 u_chi2 (
      .clk          (clk),
      .rp           (rp_pull),
      .rz           (rz_pull),
      .e0           (e0_pull),
      .e1           (e1_pull),
      .n            (n),
      .inv00        (inv00),
      .inv01        (inv01),
      .inv11        (inv11),
      .chi2_rphi    (chi2_rphi_chi2),
      .chi2_rz      (chi2_rz_chi2),
      .rz_prior     (rz_prior_chi2),
      .dchi2_rphi   (dchi2_rphi),
      .dchi2_rz     (dchi2_rz),
      .chi2_rphi_out(chi2_rphi_new),
      .chi2_rz_out  (chi2_rz_new)
  );

  otf_delay #(
      .W(4 * Chi2W),
      .N(StOut - StChi2 - KfChi2Lat)
  ) u_chi2_out_d (
      .clk(clk),
      .d  ({dchi2_rphi, dchi2_rz, chi2_rphi_new, chi2_rz_new}),
      .q  ({dchi2_rphi_out, dchi2_rz_out, chi2_rphi_out, chi2_rz_out})
  );

  // Collect the saturation flags
  logic parent_sat_out;
  logic pred_sat_out;
  logic innov_sat_out;
  logic inv_sat_out;

  otf_delay #(
      .W(1),
      .N(StOut - 1)
  ) u_parent_sat_d (
      .clk(clk),
      .d  (state_q.sat),
      .q  (parent_sat_out)
  );

  otf_delay #(
      .W(1),
      .N(StOut - StRes)
  ) u_pred_sat_d (
      .clk(clk),
      .d  (pred_sat),
      .q  (pred_sat_out)
  );

  otf_delay #(
      .W(1),
      .N(StOut - StInv)
  ) u_innov_sat_d (
      .clk(clk),
      .d  (innov_sat),
      .q  (innov_sat_out)
  );

  otf_delay #(
      .W(1),
      .N(StOut - StGain)
  ) u_inv_sat_d (
      .clk(clk),
      .d  (inv_sat),
      .q  (inv_sat_out)
  );

  // Drive the result
  // A parent that enters the prior regime after its first r-z update gets cross covariances from H1, so its
  // child drops the minor and the next update starts from the words.
  always_comb begin
    kf.res_valid = valid_q[KfLatency];
    kf.res = '0;
    kf.res.tag = tag_out;
    kf.res.state.par = par_out;
    kf.res.state.cov = cov_out;
    if (prior_out) begin
      kf.res.state.cov[kf_tri(2, 2)] = p22_minor;
      kf.res.state.cov[kf_tri(2, 3)] = p23_minor;
      kf.res.state.cov[kf_tri(3, 3)] = p33_minor;
    end
    if (!cross_out) begin
      kf.res.state.minor_mant = minor_mant_out;
      kf.res.state.minor_exp  = minor_exp_out;
    end
    kf.res.state.chi2_rphi = chi2_rphi_out;
    kf.res.state.chi2_rz = chi2_rz_out;
    kf.res.state.sat = parent_sat_out | pred_sat_out | innov_sat_out | inv_sat_out | apply_sat | (apply_sat_rz && !prior_out) | minor_sat;
    kf.res.dchi2_rphi = dchi2_rphi_out;
    kf.res.dchi2_rz = dchi2_rz_out;
  end

endmodule
