// Two-stage signed multiply-add

module otf_kf_mul #(
    parameter int unsigned AW = 27,
    parameter int unsigned BW = 18,
    parameter int unsigned CW = 2,
    localparam int unsigned ProdW = AW + BW,
    localparam int unsigned PW = ((ProdW > CW) ? ProdW : CW) + 1
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a,
    input  logic signed [BW-1:0] b,
    input  logic signed [CW-1:0] c,
    output logic signed [PW-1:0] p
);

  localparam int unsigned LoW = BW / 2;
  localparam int unsigned HiW = BW - LoW;

  logic signed [AW+LoW:0] lo_q;
  logic signed [AW+HiW-1:0] hi_q;
  logic signed [CW-1:0] c_q;

  // Form the two partial products of the split operand
  always_ff @(posedge clk) begin
    lo_q <= (AW + LoW + 1)'(a) * (AW + LoW + 1)'($signed({1'b0, b[LoW-1:0]}));
    hi_q <= (AW + HiW)'(a) * (AW + HiW)'($signed(b[BW-1:LoW]));
    c_q  <= c;
  end

  // Add the partial products and the addend
  always_ff @(posedge clk) begin
    p <= PW'(lo_q) + (PW'(hi_q) <<< LoW) + PW'(c_q);
  end

endmodule
