// Two-stage unsigned multiply

module otf_pvfind_mul #(
    parameter  int unsigned AW = 27,
    parameter  int unsigned BW = 18,
    localparam int unsigned PW = AW + BW
) (
    input  logic          clk,
    input  logic [AW-1:0] a,
    input  logic [BW-1:0] b,
    output logic [PW-1:0] p
);

  // Keep every multiply within 27 x 18 bits
  if (!((AW <= 27 && BW <= 18) || (AW <= 18 && BW <= 27))) begin : g_width_check
    $error("otf_pvfind_mul: multiply wider than 27 x 18");
  end

  // Split b into slices of at most nine bits, one partial product each
  localparam int unsigned NumSlices = (BW + 8) / 9;
  localparam int unsigned SliceW = (BW + NumSlices - 1) / NumSlices;
  localparam int unsigned PartW = AW + SliceW;

  logic [NumSlices-1:0][PartW-1:0] part_q;

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    localparam int unsigned Low = s * SliceW;
    localparam int unsigned Width = (Low + SliceW > BW) ? BW - Low : SliceW;

    always_ff @(posedge clk) begin
      part_q[s] <= PartW'(a) * PartW'(b[Low+:Width]);
    end
  end

  // Add the shifted partial products
  always_ff @(posedge clk) begin
    logic [PW-1:0] sum;
    sum = '0;
    for (int s = 0; s < NumSlices; s++) begin
      sum = sum + (PW'(part_q[s]) << (s * SliceW));
    end
    p <= sum;
  end

endmodule
