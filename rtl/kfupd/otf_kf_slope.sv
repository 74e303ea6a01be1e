// Kalman z slope in q/pT

module otf_kf_slope
  import otf_pkg::*;
  import otf_kf_pkg::*;
#(
    parameter int unsigned XW = 18,
    parameter int unsigned QW = 18
) (
    input  logic                      clk,
    input  logic        [RadiusW-1:0] r,
    input  logic        [RadiusW-1:0] rt,
    input  kf_par_t                   cot,
    input  logic signed [     QW-1:0] kr,
    input  logic signed [     QW-1:0] krt,
    input  logic signed [     XW-1:0] x,
    input  logic signed [     XW-1:0] xt,
    input  logic signed [     XW-1:0] x2,
    input  logic signed [     XW-1:0] xt2,
    output logic signed [ KfJacW-1:0] h1,
    output logic                      sat
);

  localparam int unsigned RW = RadiusW + 1;
  localparam int unsigned TW = 18;
  localparam int KfE1 = 43691;
  localparam int KfE2 = 39322;

  // Scale the squared radii by k
  logic signed [RW-1:0] r_d2;
  logic signed [RW-1:0] rt_d2;
  logic signed [RW+QW:0] rk_p;
  logic signed [RW+QW:0] rtk_p;
  logic signed [KfJacW-1:0] rk_d10;
  logic signed [KfJacW-1:0] rtk_d10;

  otf_delay #(
      .W(2 * RW),
      .N(2)
  ) u_radius_d (
      .clk(clk),
      .d  ({$signed({1'b0, r}), $signed({1'b0, rt})}),
      .q  ({r_d2, rt_d2})
  );

  otf_kf_mul #(
      .AW(RW),
      .BW(QW),
      .CW(17)
  ) u_rk (
      .clk(clk),
      .a  (r_d2),
      .b  (kr),
      .c  (17'(1 << 15)),
      .p  (rk_p)
  );

  otf_kf_mul #(
      .AW(RW),
      .BW(QW),
      .CW(17)
  ) u_rtk (
      .clk(clk),
      .a  (rt_d2),
      .b  (krt),
      .c  (17'(1 << 15)),
      .p  (rtk_p)
  );

  otf_delay #(
      .W(2 * KfJacW),
      .N(6)
  ) u_rk_d (
      .clk(clk),
      .d  ({KfJacW'(rk_p >>> 16), KfJacW'(rtk_p >>> 16)}),
      .q  ({rk_d10, rtk_d10})
  );

  // Evaluate the series derivative x/3 + 3 x^3/10
  logic signed [XW+18:0] x2e_p;
  logic signed [XW+18:0] xt2e_p;
  logic signed [TW-1:0] term;
  logic signed [TW-1:0] term_t;
  logic signed [XW-1:0] x_d8;
  logic signed [XW-1:0] xt_d8;
  logic signed [XW+TW+1:0] gd_p;
  logic signed [XW+TW+1:0] gdt_p;

  otf_kf_mul #(
      .AW(XW),
      .BW(18),
      .CW(18)
  ) u_x2e (
      .clk(clk),
      .a  (x2),
      .b  (18'(KfE2)),
      .c  (18'(1 << 16)),
      .p  (x2e_p)
  );

  otf_kf_mul #(
      .AW(XW),
      .BW(18),
      .CW(18)
  ) u_xt2e (
      .clk(clk),
      .a  (xt2),
      .b  (18'(KfE2)),
      .c  (18'(1 << 16)),
      .p  (xt2e_p)
  );

  otf_delay #(
      .W(2 * XW),
      .N(4)
  ) u_x_d (
      .clk(clk),
      .d  ({x, xt}),
      .q  ({x_d8, xt_d8})
  );

  // Add x E1 as a second product, so that no carry chain comes ahead of the partial products
  assign term   = TW'(x2e_p >>> 17);
  assign term_t = TW'(xt2e_p >>> 17);

  otf_kf_mul2 #(
      .AW(XW),
      .BW(TW),
      .CW(18)
  ) u_gd (
      .clk(clk),
      .a0 (x_d8),
      .b0 (term),
      .a1 (x_d8),
      .b1 (TW'(KfE1)),
      .c  (18'(1 << 16)),
      .p  (gd_p)
  );

  otf_kf_mul2 #(
      .AW(XW),
      .BW(TW),
      .CW(18)
  ) u_gdt (
      .clk(clk),
      .a0 (xt_d8),
      .b0 (term_t),
      .a1 (xt_d8),
      .b1 (TW'(KfE1)),
      .c  (18'(1 << 16)),
      .p  (gdt_p)
  );

  // Form dL / d q/pT
  logic signed [KfJacW+XW+1:0] lq_p;
  logic signed [KfGainW-1:0] lq_raw;
  logic signed [KfJacW-1:0] lq_q;
  logic lq_flag_q;

  otf_kf_mul2 #(
      .AW(KfJacW),
      .BW(XW),
      .CW(17)
  ) u_lq (
      .clk(clk),
      .a0 (rk_d10),
      .b0 (XW'(gd_p >>> 17)),
      .a1 (-rtk_d10),
      .b1 (XW'(gdt_p >>> 17)),
      .c  (17'(1 << 15)),
      .p  (lq_p)
  );

  assign lq_raw = KfGainW'(lq_p >>> 16);

  always_ff @(posedge clk) begin
    lq_q      <= KfJacW'(kf_clamp(lq_raw, KfJacW));
    lq_flag_q <= kf_over(lq_raw, KfJacW);
  end

  // Multiply by cot(theta)
  kf_par_t cot_d13;
  logic signed [KfParW+KfJacW:0] h1_p;
  logic signed [KfGainW-1:0] h1_raw;
  logic lq_flag_d15;

  otf_delay #(
      .W(KfParW),
      .N(13)
  ) u_cot_d (
      .clk(clk),
      .d  (cot),
      .q  (cot_d13)
  );

  otf_kf_mul #(
      .AW(KfParW),
      .BW(KfJacW),
      .CW(23)
  ) u_h1 (
      .clk(clk),
      .a  (cot_d13),
      .b  (lq_q),
      .c  (23'(1 << 21)),
      .p  (h1_p)
  );

  otf_delay #(
      .W(1),
      .N(2)
  ) u_flag_d (
      .clk(clk),
      .d  (lq_flag_q),
      .q  (lq_flag_d15)
  );

  assign h1_raw = KfGainW'(h1_p >>> 22);
  assign h1     = KfJacW'(kf_clamp(h1_raw, KfJacW));
  assign sat    = lq_flag_d15 || kf_over(h1_raw, KfJacW);

endmodule
