// Normalised contribution of one residual

module otf_refit_contrib
  import otf_refit_pkg::*;
#(
    parameter int unsigned SHIFT = RefitShiftPhi
) (
    input  logic                          clk,
    input  logic signed [  RefitResW-1:0] res,
    input  logic        [ RefitRvarW-1:0] rvar,
    output logic        [RefitScoreW-1:0] score
);

  localparam int unsigned MagW = RefitResW;
  localparam int unsigned LenW = 6;
  localparam int unsigned MantW = 12;
  localparam int unsigned VarMantW = 9;
  localparam int unsigned SqW = 2 * MantW;
  localparam int unsigned ProdW = SqW + RefitRecipW;
  localparam int unsigned ShiftW = 8;
  localparam int unsigned PartW = ProdW + 16;
  localparam int unsigned UW = RefitScoreW + 1;

  logic [MagW-1:0] mag_q;
  logic [LenW-1:0] vlen_q;
  logic [RefitRvarW-1:0] rvar_q;
  logic [MagW-1:0] mag_d_q;
  logic [LenW-1:0] rlen_q;
  logic [LenW-1:0] vlen_d_q;
  logic [VarMantW-2:0] vmant_q;
  logic [MantW-1:0] rmant_q;
  logic signed [ShiftW-1:0] shift_q;
  logic [RefitRecipW-1:0] recip;
  // Both products are nonnegative, so their sign bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ProdW+1:0] sq_p;
  logic signed [ProdW+1:0] prod_p;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ShiftW-1:0] shift_d;
  logic [UW-1:0] u_q;
  logic [RefitScoreW-1:0] score_q;

  // Stage 1: magnitude and variance length
  always_ff @(posedge clk) begin
    mag_q  <= res[RefitResW-1] ? MagW'(-res) : MagW'(res);
    vlen_q <= LenW'(refit_bitlen(64'(rvar)));
    rvar_q <= rvar;
  end

  // Stage 2: residual length and variance mantissa
  always_ff @(posedge clk) begin
    logic [RefitRvarW+VarMantW-1:0] wide;
    rlen_q   <= LenW'(refit_bitlen(64'(mag_q)));
    mag_d_q  <= mag_q;
    vlen_d_q <= vlen_q;
    wide = (RefitRvarW + VarMantW)'(rvar_q) << VarMantW;
    // Drop the leading one of the mantissa, which is always set
    vmant_q <= (VarMantW - 1)'(wide >> vlen_q);
  end

  // Stage 3: residual mantissa, reciprocal and the final shift
  always_ff @(posedge clk) begin
    logic [MagW+MantW-1:0] wide;
    wide = (MagW + MantW)'(mag_d_q) << MantW;
    rmant_q <= MantW'(wide >> rlen_q);
    shift_q <= ShiftW'(vlen_d_q) + ShiftW'(SHIFT) - ShiftW'(2 * rlen_q) - ShiftW'(1);
  end

  otf_refit_recip u_recip (
      .clk(clk),
      .idx(vmant_q),
      .y  (recip)
  );

  // Stages 4 to 7: square of the mantissa, then times the reciprocal
  otf_refit_mul #(
      .AW(MantW + 1),
      .BW(MantW + 1),
      .EW(2),
      .PW(ProdW + 2)
  ) u_square (
      .clk(clk),
      .a  ($signed({1'b0, rmant_q})),
      .b  ($signed({1'b0, rmant_q})),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (2'sd0),
      .p  (sq_p)
  );

  logic [RefitRecipW-1:0] recip_d2;

  otf_delay #(
      .W(RefitRecipW),
      .N(2)
  ) u_recip_delay (
      .clk(clk),
      .d  (recip),
      .q  (recip_d2)
  );

  otf_refit_mul #(
      .AW(SqW + 1),
      .BW(RefitRecipW + 1),
      .EW(2),
      .PW(ProdW + 2)
  ) u_prod (
      .clk(clk),
      .a  ($signed({1'b0, sq_p[SqW-1:0]})),
      .b  ($signed({1'b0, recip_d2})),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (2'sd0),
      .p  (prod_p)
  );

  otf_delay #(
      .W(ShiftW),
      .N(4)
  ) u_shift_delay (
      .clk(clk),
      .d  (shift_q),
      .q  (shift_d)
  );

  // Stage 8: shift to one bit above the score, saturating
  always_ff @(posedge clk) begin
    logic [PartW-1:0] wide;
    logic [ProdW-1:0] prod;
    prod = ProdW'(prod_p);
    if (prod == '0) begin
      u_q <= '0;
    end else if (shift_d < 0) begin
      wide = PartW'(prod) << (-shift_d);
      u_q <= (wide > PartW'({UW{1'b1}})) ? '1 : UW'(wide);
    end else begin
      wide = PartW'(prod) >> shift_d;
      u_q <= (wide > PartW'({UW{1'b1}})) ? '1 : UW'(wide);
    end
  end

  // Stage 9: round half up and limit
  always_ff @(posedge clk) begin
    logic [UW:0] rounded;
    rounded = ({1'b0, u_q} + 1'b1) >> 1;
    score_q <= (rounded > (UW + 1)'({RefitScoreW{1'b1}})) ? '1 : RefitScoreW'(rounded);
  end

  assign score = score_q;

endmodule
