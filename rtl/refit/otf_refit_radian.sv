// One radian over a radius

module otf_refit_radian
  import otf_pkg::*;
  import otf_refit_pkg::*;
(
    input  logic                        clk,
    input  logic        [  RadiusW-1:0] radius,
    output logic signed [RefitJacW-1:0] radian
);

  localparam int unsigned Entries = 128;
  localparam int unsigned SizeW = $clog2(RadiusW + 1);
  localparam int unsigned SeedW = 17;
  localparam int unsigned DropW = 9;
  localparam int unsigned FracW = 11;
  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned ProdW = 36;

  // Shift the leading one of the radius to the top, leaving the index and the upper fraction
  logic [  SizeW-1:0] size_q;
  logic [RadiusW-2:0] norm_q;

  always_ff @(posedge clk) begin
    logic [SizeW-1:0] size;
    size = SizeW'(refit_bitlen(64'(radius)));
    size_q <= size;
    norm_q <= (RadiusW - 1)'(radius << (SizeW'(RadiusW) - size));
  end

  // Look up the interval in the worker's reciprocal table
  logic [SeedW-1:0] seed;
  logic [DropW-1:0] drop;
  logic [SeedW-1:0] seed_q;
  logic [DropW-1:0] drop_q;
  logic [FracW-1:0] frac_q;

  otf_kf_recip_rom u_rom (
      .idx  (norm_q[RadiusW-2-:IndexW]),
      .value(seed),
      .drop (drop)
  );

  always_ff @(posedge clk) begin
    seed_q <= seed;
    drop_q <= drop;
    frac_q <= FracW'({norm_q[RadiusW-IndexW-2:0], 3'b0});
  end

  // Interpolate the seed
  logic signed [ProdW-1:0] step_p;
  logic [SeedW-1:0] seed_d2;
  logic [SeedW-1:0] recip_q;

  otf_refit_mul #(
      .AW(DropW + 1),
      .BW(FracW + 1),
      .EW(12),
      .PW(ProdW)
  ) u_step (
      .clk(clk),
      .a  ($signed({1'b0, drop_q})),
      .b  ($signed({1'b0, frac_q})),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (12'(1 << 10)),
      .p  (step_p)
  );

  otf_delay #(
      .W(SeedW),
      .N(2)
  ) u_seed_delay (
      .clk(clk),
      .d  (seed_q),
      .q  (seed_d2)
  );

  always_ff @(posedge clk) begin
    recip_q <= seed_d2 - SeedW'(step_p >>> 11);
  end

  // Scale by one radian in BA, rounding at the radius size
  logic [SizeW-1:0] size_d4;
  logic [SizeW-1:0] size_d6;
  logic signed [ProdW-1:0] scaled_p;

  otf_delay #(
      .W(SizeW),
      .N(4)
  ) u_size_delay (
      .clk(clk),
      .d  (size_q),
      .q  (size_d4)
  );

  otf_delay #(
      .W(SizeW),
      .N(2)
  ) u_size_delay2 (
      .clk(clk),
      .d  (size_d4),
      .q  (size_d6)
  );

  otf_refit_mul #(
      .AW(SeedW + 1),
      .BW(18),
      .EW(20),
      .PW(ProdW)
  ) u_scale (
      .clk(clk),
      .a  ($signed({1'b0, recip_q})),
      .b  (18'(RefitKi)),
      .c  (2'sd0),
      .d  (2'sd0),
      .e  (20'(1) << (size_d4 + 2)),
      .p  (scaled_p)
  );

  // Clamp to 18 bits, a zero radius giving zero
  always_ff @(posedge clk) begin
    logic [ProdW-1:0] value;
    value = ProdW'(scaled_p >>> (size_d6 + 3));
    if (size_d6 == '0) radian <= '0;
    else if (value > ProdW'((1 << 17) - 1)) radian <= RefitJacW'((1 << 17) - 1);
    else radian <= RefitJacW'(value);
  end

endmodule
