// Kalman chi-square increments

module otf_kf_chi2
  import otf_pkg::*;
  import otf_kf_pkg::*;
(
    input  logic                      clk,
    input  logic signed [ KfResW-1:0] rp,
    input  logic signed [ KfResW-1:0] rz,
    input  logic signed [ KfExpW-1:0] e0,
    input  logic signed [ KfExpW-1:0] e1,
    input  logic        [ KfExpW-1:0] n,
    input  logic signed [KfMantW-1:0] inv00,
    input  logic signed [KfMantW-1:0] inv01,
    input  logic signed [KfMantW-1:0] inv11,
    input  logic        [  Chi2W-1:0] chi2_rphi,
    input  logic        [  Chi2W-1:0] chi2_rz,
    input  logic                      rz_prior,
    output logic        [  Chi2W-1:0] dchi2_rphi,
    output logic        [  Chi2W-1:0] dchi2_rz,
    output logic        [  Chi2W-1:0] chi2_rphi_out,
    output logic        [  Chi2W-1:0] chi2_rz_out
);

  localparam int unsigned VW = KfMantW;
  localparam int unsigned Chi2Max = (1 << Chi2W) - 1;

  // Scale the residuals to pulls
  logic signed [KfGainW-1:0] w_first[KfMeasW];
  logic signed [KfShiftW-1:0] w_sh[KfMeasW];
  logic signed [KfShiftW-1:0] w_sh_q[KfMeasW];
  logic signed [KfPullW-1:0] w_q[KfMeasW];

  assign w_sh[0] = KfShiftW'(9 + int'(e0));
  assign w_sh[1] = KfShiftW'(12 + int'(e1));

  always_ff @(posedge clk) begin
    w_first[0] <= (w_sh[0] >= 1) ? (KfGainW'(rp) >>> (w_sh[0] - 1)) : (KfGainW'(rp) <<< (-w_sh[0]));
    w_first[1] <= (w_sh[1] >= 1) ? (KfGainW'(rz) >>> (w_sh[1] - 1)) : (KfGainW'(rz) <<< (-w_sh[1]));
    w_sh_q <= w_sh;
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < KfMeasW; k++) begin
      w_q[k] <=
          KfPullW'(kf_clamp((w_sh_q[k] >= 1) ? ((w_first[k] + 1) >>> 1) : w_first[k], KfPullW));
    end
  end

  // Weight the pulls by the inverse
  logic signed [KfMantW-1:0] inv[KfMeasW][KfMeasW];
  logic signed [KfMantW+KfPullW:0] vp_p[KfMeasW][KfMeasW];
  logic signed [VW-1:0] v_q[KfMeasW];
  logic signed [KfPullW-1:0] w_d3[KfMeasW];

  assign inv[0][0] = inv00;
  assign inv[0][1] = inv01;
  assign inv[1][0] = inv01;
  assign inv[1][1] = inv11;

  for (genvar j = 0; j < KfMeasW; j++) begin : g_row
    for (genvar k = 0; k < KfMeasW; k++) begin : g_col
      otf_kf_mul #(
          .AW(KfMantW),
          .BW(KfPullW),
          .CW(2)
      ) u_vp (
          .clk(clk),
          .a  (inv[j][k]),
          .b  (w_q[k]),
          .c  (2'sd0),
          .p  (vp_p[j][k])
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < KfMeasW; j++) begin
      v_q[j] <= VW'(kf_clamp(kf_rshr(KfGainW'(vp_p[j][0]) + KfGainW'(vp_p[j][1]), 17), VW));
    end
  end

  otf_delay #(
      .W(2 * KfPullW),
      .N(3)
  ) u_w_d (
      .clk(clk),
      .d  ({w_q[0], w_q[1]}),
      .q  ({w_d3[0], w_d3[1]})
  );

  // Multiply each pull by its weighted sum
  logic signed [VW+KfPullW:0] e_p[KfMeasW];
  logic [KfExpW-1:0] n_d5;
  logic signed [KfShiftW-1:0] e_sh;
  logic signed [KfGainW-1:0] e_first[KfMeasW];
  logic signed [KfShiftW-1:0] e_sh_q;
  logic [Chi2W-1:0] inc_q[KfMeasW];
  logic [Chi2W-1:0] chi2_d8[KfMeasW];
  logic rz_prior_d8;

  for (genvar j = 0; j < KfMeasW; j++) begin : g_inc
    otf_kf_mul #(
        .AW(VW),
        .BW(KfPullW),
        .CW(2)
    ) u_e (
        .clk(clk),
        .a  (v_q[j]),
        .b  (w_d3[j]),
        .c  (2'sd0),
        .p  (e_p[j])
    );
  end

  otf_delay #(
      .W(KfExpW),
      .N(5)
  ) u_n_d (
      .clk(clk),
      .d  (n),
      .q  (n_d5)
  );

  otf_delay #(
      .W(2 * Chi2W),
      .N(8)
  ) u_chi2_d (
      .clk(clk),
      .d  ({chi2_rphi, chi2_rz}),
      .q  ({chi2_d8[0], chi2_d8[1]})
  );

  otf_delay #(
      .W(1),
      .N(8)
  ) u_prior_d (
      .clk(clk),
      .d  (rz_prior),
      .q  (rz_prior_d8)
  );

  assign e_sh = KfShiftW'(int'(n_d5) - 30);

  always_ff @(posedge clk) begin
    for (int j = 0; j < KfMeasW; j++) begin
      e_first[j] <= (e_sh >= 1) ? (KfGainW'(e_p[j]) >>> (e_sh - 1)) : KfGainW'(e_p[j]);
    end
    e_sh_q <= e_sh;
  end

  // Round or shift the increments left, saturating a shift that leaves the chi-square range
  logic signed [KfGainW-1:0] inc_value_q[KfMeasW];

  always_ff @(posedge clk) begin
    logic signed [KfGainW-1:0] value;
    int unsigned left;
    for (int j = 0; j < KfMeasW; j++) begin
      if (e_sh_q >= 1) begin
        value = (e_first[j] + 1) >>> 1;
      end else begin
        left = unsigned'(-int'(e_sh_q));
        if (e_first[j] <= 0) value = '0;
        else if (kf_bitlen(e_first[j]) + left > Chi2W) value = KfGainW'(Chi2Max);
        else value = e_first[j] <<< left;
      end
      inc_value_q[j] <= value;
    end
  end

  // Clamp to the chi-square range
  always_ff @(posedge clk) begin
    for (int j = 0; j < KfMeasW; j++) begin
      if (inc_value_q[j] < 0) inc_q[j] <= '0;
      else if (inc_value_q[j] > KfGainW'(Chi2Max)) inc_q[j] <= Chi2W'(Chi2Max);
      else inc_q[j] <= Chi2W'(inc_value_q[j]);
    end
  end

  // Drop the r-z increment while cot(theta) still rests on the seed prior, and accumulate
  logic [Chi2W-1:0] inc_rz;

  assign inc_rz = rz_prior_d8 ? '0 : inc_q[1];

  always_ff @(posedge clk) begin
    logic [Chi2W:0] total;
    dchi2_rphi <= inc_q[0];
    dchi2_rz   <= inc_rz;
    total = {1'b0, chi2_d8[0]} + {1'b0, inc_q[0]};
    chi2_rphi_out <= total[Chi2W] ? Chi2W'(Chi2Max) : total[Chi2W-1:0];
    total = {1'b0, chi2_d8[1]} + {1'b0, inc_rz};
    chi2_rz_out <= total[Chi2W] ? Chi2W'(Chi2Max) : total[Chi2W-1:0];
  end

endmodule
