// Helix series terms at one radius

module otf_refit_series
  import otf_pkg::*;
  import otf_refit_pkg::*;
(
    input  logic                          clk,
    input  logic        [    RadiusW-1:0] radius,
    input  logic signed [  RefitJacW-1:0] qh,
    output logic signed [  RefitJacW-1:0] g,
    output logic signed [  RefitJacW-1:0] gp,
    output logic signed [RefitLeverW-1:0] lever_series
);

  localparam int unsigned XW = 19;
  localparam int unsigned ProdW = 40;

  logic signed [ProdW-1:0] kr_p;
  logic signed [ProdW-1:0] x_p;
  logic signed [ProdW-1:0] x2_p;
  logic signed [ProdW-1:0] x4_p;
  logic signed [ProdW-1:0] g_p;
  logic signed [ProdW-1:0] gp_p;
  logic signed [RefitJacW-1:0] qh_d2;
  logic signed [RefitJacW-1:0] kr;
  logic signed [ProdW-1:0] x_round;
  logic signed [RefitJacW-1:0] x;
  logic signed [XW-1:0] x2;
  logic signed [XW-1:0] x2_d2;
  logic signed [XW-1:0] x4;

  // Scale the radius by k
  otf_refit_mul #(
      .AW(RefitRW),
      .BW(18),
      .EW(17),
      .PW(ProdW)
  ) u_kr (
      .clk(clk),
      .a  ($signed({1'b0, radius})),
      .b  (18'(RefitKr)),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (17'(1 << 15)),
      .p  (kr_p)
  );

  otf_delay #(
      .W(RefitJacW),
      .N(2)
  ) u_qh_delay (
      .clk(clk),
      .d  (qh),
      .q  (qh_d2)
  );

  assign kr = RefitJacW'(kr_p >>> 16);

  // Form x = k r q/pT
  otf_refit_mul #(
      .AW(RefitJacW),
      .BW(RefitJacW),
      .EW(16),
      .PW(ProdW)
  ) u_x (
      .clk(clk),
      .a  (kr),
      .b  (qh_d2),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (16'(1 << 14)),
      .p  (x_p)
  );

  // Clamp x to 18 bits
  always_comb begin
    x_round = x_p >>> 15;
    if (x_round > ProdW'((1 << 17) - 1)) x = RefitJacW'((1 << 17) - 1);
    else if (x_round < -ProdW'(1 << 17)) x = -RefitJacW'(1 << 17);
    else x = RefitJacW'(x_round);
  end

  // Square and fourth power
  otf_refit_mul #(
      .AW(RefitJacW),
      .BW(RefitJacW),
      .EW(18),
      .PW(ProdW)
  ) u_x2 (
      .clk(clk),
      .a  (x),
      .b  (x),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (18'(1 << 16)),
      .p  (x2_p)
  );

  assign x2 = XW'(x2_p >>> 17);

  otf_refit_mul #(
      .AW(XW),
      .BW(XW),
      .EW(18),
      .PW(ProdW)
  ) u_x4 (
      .clk(clk),
      .a  (x2),
      .b  (x2),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (18'(1 << 16)),
      .p  (x4_p)
  );

  otf_delay #(
      .W(XW),
      .N(2)
  ) u_x2_delay (
      .clk(clk),
      .d  (x2),
      .q  (x2_d2)
  );

  assign x4 = XW'(x4_p >>> 17);

  // Series of asin and of its derivative
  otf_refit_mul #(
      .AW(XW),
      .BW(18),
      .CW(XW),
      .DW(18),
      .EW(18),
      .PW(ProdW)
  ) u_g (
      .clk(clk),
      .a  (x2_d2),
      .b  (18'(RefitG1)),
      .c  (x4),
      .d  (18'(RefitG2)),
      .e  (18'(1 << 16)),
      .p  (g_p)
  );

  otf_refit_mul #(
      .AW(XW),
      .BW(18),
      .CW(XW),
      .DW(18),
      .EW(18),
      .PW(ProdW)
  ) u_gp (
      .clk(clk),
      .a  (x2_d2),
      .b  (18'(RefitD1)),
      .c  (x4),
      .d  (18'(RefitD2)),
      .e  (18'(1 << 16)),
      .p  (gp_p)
  );

  // Series of the d0 lever, 1 - 3 x^2 / 2 - 5 x^4 / 8, one cycle before g
  always_ff @(posedge clk) begin
    logic signed [RefitLeverW+2:0] sum;
    sum = 23'(x2_d2) * 23'sd12 + 23'(x4) * 23'sd5 + 23'sd4;
    lever_series <= RefitLeverW'(23'sd131072 - (sum >>> 3));
  end

  assign g  = RefitJacW'(g_p >>> 17);
  assign gp = RefitJacW'(gp_p >>> 17);

endmodule
