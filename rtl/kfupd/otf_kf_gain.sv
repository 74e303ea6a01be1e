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
    output logic signed [KfMantW-1:0] kap  [NP][KfMeasW],
    output logic        [ KfExpW-1:0] f    [NP][KfMeasW]
);

  localparam int unsigned PW = KfUW + KfMantW + 1;

  logic signed [KfMantW-1:0] inv[KfMeasW][KfMeasW];
  logic signed [KfExpW-1:0] e0_d2;
  logic signed [KfExpW-1:0] e1_d2;

  assign inv[0][0] = inv00;
  assign inv[0][1] = inv01;
  assign inv[1][0] = inv01;
  assign inv[1][1] = inv11;

  otf_delay #(
      .W(2 * KfExpW),
      .N(2)
  ) u_e_d (
      .clk(clk),
      .d  ({e0, e1}),
      .q  ({e0_d2, e1_d2})
  );

  for (genvar i = 0; i < NP; i++) begin : g_par
    for (genvar k = 0; k < KfMeasW; k++) begin : g_meas
      logic signed [PW-1:0] prod_p[KfMeasW];
      logic signed [KfGainW-1:0] term_q[KfMeasW];
      logic signed [KfGainW-1:0] gain_q;

      // Multiply U by the columns of the inverse
      for (genvar j = 0; j < KfMeasW; j++) begin : g_term
        otf_kf_mul #(
            .AW(KfUW),
            .BW(KfMantW),
            .CW(2)
        ) u_prod (
            .clk(clk),
            .a  (u[i][j]),
            .b  (inv[j][k]),
            .c  (2'sd0),
            .p  (prod_p[j])
        );
      end

      // Undo the scaling of S and add the two terms
      always_ff @(posedge clk) begin
        term_q[0] <= KfGainW'(prod_p[0]) <<< (4 - int'(e0_d2));
        term_q[1] <= KfGainW'(prod_p[1]) <<< (4 - int'(e1_d2));
      end

      always_ff @(posedge clk) begin
        gain_q <= term_q[0] + term_q[1];
      end

      // Normalise to a 27-bit mantissa
      always_ff @(posedge clk) begin
        logic [KfExpW-1:0] shift;
        shift = (kf_bitlen(gain_q) > 26) ? KfExpW'(kf_bitlen(gain_q) - 26) : '0;
        kap[i][k] <= KfMantW'(gain_q >>> shift);
        f[i][k]   <= shift;
      end
    end
  end

endmodule
