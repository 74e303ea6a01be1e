// Two-stage multiply-add

module otf_geom_mul #(
    parameter int unsigned AW = 16,
    parameter int unsigned BW = 16,
    parameter int unsigned PW = 40,
    parameter bit ASigned = 1'b1,
    parameter bit BSigned = 1'b1
) (
    input  logic                 clk,
    input  logic        [AW-1:0] a,
    input  logic        [BW-1:0] b,
    input  logic signed [PW-1:0] addend,
    output logic signed [PW-1:0] p
);

  localparam int unsigned SplitW = 8;
  localparam int unsigned HighW = BW - SplitW;
  localparam int unsigned HighProdW = AW + HighW + 2;
  localparam int unsigned LowProdW = AW + SplitW + 2;

  logic signed [AW:0] a_ext;
  logic signed [HighW:0] b_high;
  logic signed [SplitW:0] b_low;
  logic signed [HighProdW-1:0] prod_high;
  logic signed [LowProdW-1:0] prod_low;
  logic signed [PW-1:0] addend_q;

  // Extend the operands by their signedness
  assign a_ext  = {ASigned & a[AW-1], a};
  assign b_high = {BSigned & b[BW-1], b[BW-1:SplitW]};
  assign b_low  = {1'b0, b[SplitW-1:0]};

  // Form two partial products
  always_ff @(posedge clk) begin
    prod_high <= a_ext * b_high;
    prod_low  <= a_ext * b_low;
    addend_q  <= addend;
  end

  // Add them with the addend
  always_ff @(posedge clk) begin
    p <= (PW'(prod_high) <<< SplitW) + PW'(prod_low) + addend_q;
  end

endmodule
