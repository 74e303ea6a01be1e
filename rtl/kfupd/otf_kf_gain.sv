// Kalman gain mantissas

module otf_kf_gain
  import otf_pkg::*;
  import otf_kf_pkg::*;
#(
    parameter int unsigned NP = KfParBase
) (
    input  logic                      clk,
    input  logic signed [   KfUW-1:0] u    [NP][KfMeasW],
    input  logic signed [KfMantW-1:0] inv00,
    input  logic signed [KfMantW-1:0] inv01,
    input  logic signed [KfMantW-1:0] inv11,
    input  logic signed [ KfExpW-1:0] e0,
    input  logic signed [ KfExpW-1:0] e1,
    output logic signed [ KfKapW-1:0] kap  [NP][KfMeasW],
    output logic        [ KfExpW-1:0] f    [NP][KfMeasW]
);

  localparam int unsigned PW = KfUW + KfKapW + 1;

  // Round the inverse to narrow mantissas with their own exponents
  logic signed [KfMantW-1:0] inv[KfMeasW][KfMeasW];
  logic signed [KfKapW-1:0] inv_q[KfMeasW][KfMeasW];
  logic [KfExpW-1:0] inv_shift_q[KfMeasW][KfMeasW];
  logic [KfExpW-1:0] inv_shift_d3[KfMeasW][KfMeasW];
  logic signed [KfUW-1:0] u_q[NP][KfMeasW];
  logic signed [KfExpW-1:0] e0_d3;
  logic signed [KfExpW-1:0] e1_d3;

  assign inv[0][0] = inv00;
  assign inv[0][1] = inv01;
  assign inv[1][0] = inv01;
  assign inv[1][1] = inv11;

  always_ff @(posedge clk) begin
    logic [KfExpW-1:0] shift;
    for (int j = 0; j < KfMeasW; j++) begin
      for (int k = 0; k < KfMeasW; k++) begin
        shift = kf_mant_shift(KfGainW'(inv[j][k]));
        inv_q[j][k] <= kf_mant(KfGainW'(inv[j][k]), shift);
        inv_shift_q[j][k] <= shift;
      end
    end
    u_q <= u;
  end

  otf_delay #(
      .W(4 * KfExpW),
      .N(2)
  ) u_shift_d (
      .clk(clk),
      .d  ({inv_shift_q[0][0], inv_shift_q[0][1], inv_shift_q[1][0], inv_shift_q[1][1]}),
      .q  ({inv_shift_d3[0][0], inv_shift_d3[0][1], inv_shift_d3[1][0], inv_shift_d3[1][1]})
  );

  otf_delay #(
      .W(2 * KfExpW),
      .N(3)
  ) u_e_d (
      .clk(clk),
      .d  ({e0, e1}),
      .q  ({e0_d3, e1_d3})
  );

  for (genvar i = 0; i < NP; i++) begin : g_par
    for (genvar k = 0; k < KfMeasW; k++) begin : g_meas
      logic signed [PW-1:0] prod_p[KfMeasW];
      logic signed [KfGainW-1:0] gain_q;

      // Multiply U by the columns of the inverse
      for (genvar j = 0; j < KfMeasW; j++) begin : g_term
        otf_kf_mul #(
            .AW(KfUW),
            .BW(KfKapW),
            .CW(2)
        ) u_prod (
            .clk(clk),
            .a  (u_q[i][j]),
            .b  (inv_q[j][k]),
            .c  (2'sd0),
            .p  (prod_p[j])
        );
      end

      // Undo the scaling of S and of the mantissas, and add the two terms
      always_ff @(posedge clk) begin
        gain_q <= (KfGainW'(prod_p[0]) <<< (4 - int'(e0_d3) + int'(inv_shift_d3[0][k])))
            + (KfGainW'(prod_p[1]) <<< (4 - int'(e1_d3) + int'(inv_shift_d3[1][k])));
      end

      // Round to a narrow mantissa
      always_ff @(posedge clk) begin
        logic [KfExpW-1:0] shift;
        shift = kf_mant_shift(gain_q);
        kap[i][k] <= kf_mant(gain_q, shift);
        f[i][k]   <= shift;
      end
    end
  end

endmodule
