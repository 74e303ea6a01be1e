// Residual variance of one view

module otf_refit_view
  import otf_pkg::*;
  import otf_refit_pkg::*;
#(
    parameter bit LEVER = 1'b1
) (
    input  logic                         clk,
    // Cycle 0
    input  logic signed [ RefitJacW-1:0] jac,
    input  logic signed [ RefitJacW-1:0] lever,
    input  logic signed [    KfCovW-1:0] cov_aa,
    input  logic signed [    KfCovW-1:0] cov_ab,
    input  logic signed [    KfCovW-1:0] cov_bb,
    input  logic signed [    KfCovW-1:0] cov_ad,
    input  logic signed [    KfCovW-1:0] cov_bd,
    input  logic signed [    KfCovW-1:0] cov_dd,
    // Cycle 2
    input  logic        [RefitRvarW-1:0] var_scaled,
    input  logic        [RefitRvarW-1:0] var_floor,
    // Cycle 5
    output logic        [RefitRvarW-1:0] rvar
);

  localparam int unsigned JW = RefitJacW;
  localparam int unsigned RvW = RefitRvarW;
  localparam int unsigned ProdW = 50;

  // P H' for the row (jac, 1, lever), cycle 2
  localparam int unsigned Columns = LEVER ? 3 : 2;

  logic signed [KfCovW-1:0] col_first[3];
  logic signed [KfCovW-1:0] col_second[3];
  logic signed [KfCovW-1:0] col_lever[3];
  logic signed [KfCovW-1:0] ph[3];
  logic signed [JW-1:0] jac_d2;
  logic signed [JW-1:0] lever_d2;

  assign col_first  = '{cov_aa, cov_ab, cov_ad};
  assign col_second = '{cov_ab, cov_bb, cov_bd};
  assign col_lever  = '{cov_ad, cov_bd, cov_dd};

  for (genvar i = 0; i < Columns; i++) begin : g_column
    logic signed [ProdW-1:0] ph_p;

    otf_refit_mul #(
        .AW(KfCovW),
        .BW(JW + 3),
        .CW(KfCovW),
        .DW(JW),
        .EW(46),
        .PW(ProdW)
    ) u_ph (
        .clk(clk),
        .a  (col_first[i]),
        .b  ({jac, 3'b0}),
        .c  (LEVER ? col_lever[i] : '0),
        .d  (LEVER ? lever : '0),
        .e  ((46'(col_second[i]) <<< 17) + 46'(1 << 18)),
        .p  (ph_p)
    );

    assign ph[i] = KfCovW'(refit_clamp(64'(ph_p >>> 19), KfCovW));
  end

  otf_delay #(
      .W(JW),
      .N(2)
  ) u_jac_delay (
      .clk(clk),
      .d  (jac),
      .q  (jac_d2)
  );

  if (LEVER) begin : g_lever
    otf_delay #(
        .W(JW),
        .N(2)
    ) u_lever_delay (
        .clk(clk),
        .d  (lever),
        .q  (lever_d2)
    );
  end else begin : g_no_lever
    // Leave the lever column unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_lever;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_lever = ^{lever, cov_ad, cov_bd, cov_dd};
    assign ph[2] = '0;
    assign lever_d2 = '0;
  end

  // H P H', cycle 4
  logic signed [ProdW-1:0] hph_p;
  logic signed [  RvW-1:0] hph;

  otf_refit_mul #(
      .AW(KfCovW),
      .BW(JW + 3),
      .CW(KfCovW),
      .DW(JW),
      .EW(46),
      .PW(ProdW)
  ) u_hph (
      .clk(clk),
      .a  (ph[0]),
      .b  ({jac_d2, 3'b0}),
      .c  (ph[2]),
      .d  (lever_d2),
      .e  ((46'(ph[1]) <<< 17) + 46'(1 << 14)),
      .p  (hph_p)
  );

  assign hph = RvW'(hph_p >>> 15);

  // Floor and limit of the variance, cycle 3
  logic [RvW-1:0] floor_q[2];
  logic signed [RvW-1:0] limit_q[2];
  logic signed [RvW-1:0] var_q[2];

  always_ff @(posedge clk) begin
    floor_q[0] <= var_floor;
    limit_q[0] <= $signed(var_scaled) - $signed(var_floor);
    var_q[0]   <= $signed(var_scaled);
    floor_q[1] <= floor_q[0];
    limit_q[1] <= limit_q[0];
    var_q[1]   <= var_q[0];
  end

  // V - HPH' above its floor, cycle 5
  always_ff @(posedge clk) begin
    rvar <= (hph <= limit_q[1]) ? RvW'(var_q[1] - hph) : floor_q[1];
  end

endmodule
