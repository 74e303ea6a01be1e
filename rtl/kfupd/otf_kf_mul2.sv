// Two-stage signed sum of two products

module otf_kf_mul2 #(
    parameter int unsigned AW = 27,
    parameter int unsigned BW = 18,
    parameter int unsigned CW = 2,
    parameter int unsigned ShiftA = 0,
    localparam int unsigned ProdW = AW + BW + ShiftA + 1,
    localparam int unsigned PW = ((ProdW > CW) ? ProdW : CW) + 1
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a0,
    input  logic signed [BW-1:0] b0,
    input  logic signed [AW-1:0] a1,
    input  logic signed [BW-1:0] b1,
    input  logic signed [CW-1:0] c,
    output logic signed [PW-1:0] p
);

  // Keep every multiply within 27 x 18 bits
  if (!((AW <= 27 && BW <= 18) || (AW <= 18 && BW <= 27))) begin : g_width_check
    $error("otf_kf_mul2: multiply wider than 27 x 18");
  end

  // Split each b into slices of at most nine bits, as in otf_kf_mul
  localparam int unsigned NumSlices = (BW + 8) / 9;
  localparam int unsigned SliceW = (BW + NumSlices - 1) / NumSlices;
  localparam int unsigned TopW = BW - SliceW * (NumSlices - 1);
  localparam int unsigned PartW = AW + SliceW + 1;

  logic signed [PartW-1:0] part0_q[NumSlices];
  logic signed [PartW-1:0] part1_q[NumSlices];
  logic signed [CW-1:0] c_q;

  // Form the partial products, the top slices signed and the others unsigned
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    if (s == NumSlices - 1) begin : g_top
      always_ff @(posedge clk) begin
        part0_q[s] <= PartW'(a0) * PartW'($signed(b0[BW-1-:TopW]));
        part1_q[s] <= PartW'(a1) * PartW'($signed(b1[BW-1-:TopW]));
      end
    end else begin : g_low
      always_ff @(posedge clk) begin
        part0_q[s] <= PartW'(a0) * PartW'($signed({1'b0, b0[s*SliceW+:SliceW]}));
        part1_q[s] <= PartW'(a1) * PartW'($signed({1'b0, b1[s*SliceW+:SliceW]}));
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
      sum = sum + (PW'(part0_q[s]) <<< (s * SliceW + ShiftA)) + (PW'(part1_q[s]) <<< (s * SliceW));
    end
    p <= sum;
  end

endmodule
