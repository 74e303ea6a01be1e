// Interpolated reciprocal seed

module otf_kf_recip
  import otf_kf_pkg::*;
(
    input  logic                      clk,
    input  logic        [KfFracW-1:0] frac,
    output logic signed [KfSeedW-1:0] y,
    output logic signed [KfSeedW-1:0] y_neg
);

  // Look up the interval and scale its drop by the fraction
  logic [16:0] value;
  logic [8:0] drop;
  logic [16:0] value_d2;
  logic signed [22:0] drop_p;

  otf_kf_recip_rom u_rom (
      .idx  (frac[KfFracW-1-:7]),
      .value(value),
      .drop (drop)
  );

  otf_kf_mul #(
      .AW(10),
      .BW(12),
      .CW(12)
  ) u_drop (
      .clk(clk),
      .a  ($signed({1'b0, drop})),
      .b  ($signed({1'b0, frac[KfFracW-8:0]})),
      .c  (12'(1 << 10)),
      .p  (drop_p)
  );

  otf_delay #(
      .W(17),
      .N(2)
  ) u_value_d (
      .clk(clk),
      .d  (value),
      .q  (value_d2)
  );

  // Form -y beside y, so that a multiply by -y has no negation ahead of its partial products
  always_ff @(posedge clk) begin
    y     <= $signed({1'b0, value_d2}) - KfSeedW'(drop_p >>> 11);
    y_neg <= KfSeedW'(drop_p >>> 11) - $signed({1'b0, value_d2});
  end

endmodule
