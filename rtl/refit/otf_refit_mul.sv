// Two-stage sum of two signed products and an addend

module otf_refit_mul #(
    parameter int unsigned AW = 27,
    parameter int unsigned BW = 18,
    parameter int unsigned CW = 2,
    parameter int unsigned DW = 2,
    parameter int unsigned EW = 2,
    parameter int unsigned PW = 48
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a,
    input  logic signed [BW-1:0] b,
    input  logic signed [CW-1:0] c,
    input  logic signed [DW-1:0] d,
    input  logic signed [EW-1:0] e,
    output logic signed [PW-1:0] p
);

  // Slice b and d into at most nine bits, so that every partial product is at most 27 x 9
  localparam int unsigned SlicesB = (BW + 8) / 9;
  localparam int unsigned SliceBW = (BW + SlicesB - 1) / SlicesB;
  localparam int unsigned TopBW = BW - SliceBW * (SlicesB - 1);
  localparam int unsigned PartBW = AW + SliceBW + 1;
  localparam int unsigned SlicesD = (DW + 8) / 9;
  localparam int unsigned SliceDW = (DW + SlicesD - 1) / SlicesD;
  localparam int unsigned TopDW = DW - SliceDW * (SlicesD - 1);
  localparam int unsigned PartDW = CW + SliceDW + 1;

  logic signed [PartBW-1:0] part_b_q[SlicesB];
  logic signed [PartDW-1:0] part_d_q[SlicesD];
  logic signed [EW-1:0] e_q;

  // Form the partial products, the top slice signed and the others unsigned
  for (genvar s = 0; s < SlicesB; s++) begin : g_slice_b
    if (s == SlicesB - 1) begin : g_top
      always_ff @(posedge clk) begin
        part_b_q[s] <= PartBW'(a) * PartBW'($signed(b[BW-1-:TopBW]));
      end
    end else begin : g_low
      always_ff @(posedge clk) begin
        part_b_q[s] <= PartBW'(a) * PartBW'($signed({1'b0, b[s*SliceBW+:SliceBW]}));
      end
    end
  end

  for (genvar s = 0; s < SlicesD; s++) begin : g_slice_d
    if (s == SlicesD - 1) begin : g_top
      always_ff @(posedge clk) begin
        part_d_q[s] <= PartDW'(c) * PartDW'($signed(d[DW-1-:TopDW]));
      end
    end else begin : g_low
      always_ff @(posedge clk) begin
        part_d_q[s] <= PartDW'(c) * PartDW'($signed({1'b0, d[s*SliceDW+:SliceDW]}));
      end
    end
  end

  always_ff @(posedge clk) begin
    e_q <= e;
  end

  // Add the shifted partial products and the addend
  always_ff @(posedge clk) begin
    logic signed [PW-1:0] sum;
    sum = PW'(e_q);
    for (int s = 0; s < SlicesB; s++) sum = sum + (PW'(part_b_q[s]) <<< (s * SliceBW));
    for (int s = 0; s < SlicesD; s++) sum = sum + (PW'(part_d_q[s]) <<< (s * SliceDW));
    p <= sum;
  end

endmodule
