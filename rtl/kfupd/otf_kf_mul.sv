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

  // Keep every multiply within 27 x 18 bits
  if (!((AW <= 27 && BW <= 18) || (AW <= 18 && BW <= 27))) begin : g_width_check
    $error("otf_kf_mul: multiply wider than 27 x 18");
  end

  // Split b into slices of at most nine bits, so that each partial product is at most 27 x 9
  localparam int unsigned NumSlices = (BW + 8) / 9;
  localparam int unsigned SliceW = (BW + NumSlices - 1) / NumSlices;
  localparam int unsigned TopW = BW - SliceW * (NumSlices - 1);
  localparam int unsigned PartW = AW + SliceW + 1;

  logic signed [PartW-1:0] part_q[NumSlices];
  logic signed [CW-1:0] c_q;

  // Form the partial products, the top slice signed and the others unsigned
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    if (s == NumSlices - 1) begin : g_top
      always_ff @(posedge clk) begin
        part_q[s] <= PartW'(a) * PartW'($signed(b[BW-1-:TopW]));
      end
    end else begin : g_low
      always_ff @(posedge clk) begin
        part_q[s] <= PartW'(a) * PartW'($signed({1'b0, b[s*SliceW+:SliceW]}));
      end
    end
  end

  always_ff @(posedge clk) begin
    c_q <= c;
  end

  // Add the shifted partial products and the addend
  always_ff @(posedge clk) begin
    logic signed [PW-1:0] sum;
    sum = PW'(c_q);
    for (int s = 0; s < NumSlices; s++) begin
      sum = sum + (PW'(part_q[s]) <<< (s * SliceW));
    end
    p <= sum;
  end

endmodule
