// Helix terms scaled by one radius

module otf_refit_terms
  import otf_pkg::*;
  import otf_refit_pkg::*;
#(
    parameter bit FIT_D0 = 1'b1,
    parameter bit ROUND_LEVER = 1'b0,
    localparam int unsigned ProdW = 40
) (
    input  logic                        clk,
    // Cycle 1
    input  logic        [  RadiusW-1:0] radius,
    input  logic signed [RefitJacW-1:0] qh,
    // Cycle 12
    output logic signed [    ProdW-1:0] lever,
    // Cycle 13
    output logic signed [    ProdW-1:0] rg,
    output logic signed [    ProdW-1:0] rgp
);

  localparam int unsigned JW = RefitJacW;

  logic signed [JW-1:0] g;
  logic signed [JW-1:0] gp;
  logic signed [RefitLeverW-1:0] lever_series;
  logic [RadiusW-1:0] radius_d10;

  // Series terms at the radius
  otf_refit_series u_series (
      .clk         (clk),
      .radius      (radius),
      .qh          (qh),
      .g           (g),
      .gp          (gp),
      .lever_series(lever_series)
  );

  otf_delay #(
      .W(RadiusW),
      .N(10)
  ) u_radius_delay (
      .clk(clk),
      .d  (radius),
      .q  (radius_d10)
  );

  // Scale both terms by the radius
  otf_refit_mul #(
      .AW(RefitRW),
      .BW(JW),
      .PW(ProdW)
  ) u_rg (
      .clk(clk),
      .a  ($signed({1'b0, radius_d10})),
      .b  (g),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (2'sd0),
      .p  (rg)
  );

  otf_refit_mul #(
      .AW(RefitRW),
      .BW(JW),
      .PW(ProdW)
  ) u_rgp (
      .clk(clk),
      .a  ($signed({1'b0, radius_d10})),
      .b  (gp),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (2'sd0),
      .p  (rgp)
  );

  // Lever of d0
  if (FIT_D0) begin : g_lever
    logic signed [JW-1:0] radian;
    logic signed [JW-1:0] radian_q;

    otf_refit_radian u_radian (
        .clk   (clk),
        .radius(radius),
        .radian(radian)
    );

    always_ff @(posedge clk) begin
      radian_q <= radian;
    end

    // Round on one side only, because the caller subtracts the other side's product. Without rounding
    // the addend stays two bits wide, since hierarchical synthesis keeps the flops of a zero addend.
    localparam int unsigned RoundW = ROUND_LEVER ? 18 : 2;

    otf_refit_mul #(
        .AW(JW),
        .BW(RefitLeverW),
        .EW(RoundW),
        .PW(ProdW)
    ) u_lever (
        .clk(clk),
        .a  (radian_q),
        .b  (lever_series),
        .c  (2'sd0),
        .d  (2'sd0),
        .e  (ROUND_LEVER ? RoundW'(1 << 16) : RoundW'(0)),
        .p  (lever)
    );
  end else begin : g_no_lever
    // Leave the lever series unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_lever;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_lever = ^lever_series;
    assign lever = '0;
  end

endmodule
