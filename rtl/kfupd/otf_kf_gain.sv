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
    output logic        [ KfExpW-1:0] f    [NP][KfMeasW],
    output logic signed [   KfUW-1:0] wide [NP][KfMeasW],
    output logic        [ KfExpW-1:0] fw   [NP][KfMeasW],
    output logic signed [ KfKapW-1:0] um   [NP][KfMeasW],
    output logic        [ KfExpW-1:0] gu   [NP][KfMeasW]
);

  localparam int unsigned PW = 2 * KfKapW + 1;

  // Round the inverse to narrow mantissas with their own exponents
  logic signed [KfMantW-1:0] inv[KfMeasW][KfMeasW];
  logic signed [KfKapW-1:0] inv_q[KfMeasW][KfMeasW];
  logic [KfExpW-1:0] inv_shift_q[KfMeasW][KfMeasW];
  logic [KfExpW-1:0] inv_shift_d3[KfMeasW][KfMeasW];
  logic signed [KfKapW-1:0] um_q[NP][KfMeasW];
  logic [KfExpW-1:0] gu_q[NP][KfMeasW];
  logic [KfExpW-1:0] gu_d3[NP][KfMeasW];
  logic signed [KfExpW-1:0] e0_d3;
  logic signed [KfExpW-1:0] e1_d3;

  assign inv[0][0] = inv00;
  assign inv[0][1] = inv01;
  assign inv[1][0] = inv01;
  assign inv[1][1] = inv11;

  logic signed [KfMantW-1:0] inv_value_q[KfMeasW][KfMeasW];
  logic signed [KfUW-1:0] u_value_q[NP][KfMeasW];
  logic [KfExpW-1:0] gu_q2[NP][KfMeasW];

  // Find the exponents first and round in the next stage
  always_ff @(posedge clk) begin
    for (int j = 0; j < KfMeasW; j++) begin
      for (int k = 0; k < KfMeasW; k++) begin
        inv_value_q[j][k] <= inv[j][k];
        inv_shift_q[j][k] <= kf_mant_shift(KfGainW'(inv[j][k]));
      end
    end
    for (int i = 0; i < NP; i++) begin
      for (int k = 0; k < KfMeasW; k++) begin
        u_value_q[i][k] <= u[i][k];
        gu_q[i][k] <= kf_mant_shift(KfGainW'(u[i][k]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < KfMeasW; j++) begin
      for (int k = 0; k < KfMeasW; k++) begin
        inv_q[j][k] <= kf_mant(KfGainW'(inv_value_q[j][k]), inv_shift_q[j][k]);
      end
    end
    for (int i = 0; i < NP; i++) begin
      for (int k = 0; k < KfMeasW; k++) begin
        um_q[i][k]  <= kf_mant(KfGainW'(u_value_q[i][k]), gu_q[i][k]);
        gu_q2[i][k] <= gu_q[i][k];
      end
    end
  end

  // Carry the narrow U to the covariance update
  for (genvar i = 0; i < NP; i++) begin : g_um
    for (genvar k = 0; k < KfMeasW; k++) begin : g_meas
      otf_delay #(
          .W(KfExpW),
          .N(2)
      ) u_gu_d (
          .clk(clk),
          .d  (gu_q[i][k]),
          .q  (gu_d3[i][k])
      );

      otf_delay #(
          .W(KfKapW + KfExpW),
          .N(KfGainLat - 2)
      ) u_um_d (
          .clk(clk),
          .d  ({um_q[i][k], gu_q2[i][k]}),
          .q  ({um[i][k], gu[i][k]})
      );
    end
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

      // Multiply the narrow U by the columns of the inverse
      for (genvar j = 0; j < KfMeasW; j++) begin : g_term
        otf_kf_mul #(
            .AW(KfKapW),
            .BW(KfKapW),
            .CW(2)
        ) u_prod (
            .clk(clk),
            .a  (um_q[i][j]),
            .b  (inv_q[j][k]),
            .c  (2'sd0),
            .p  (prod_p[j])
        );
      end

      // Find the exponents of both terms while the products form
      logic [KfShiftW-1:0] left_q[KfMeasW];

      always_ff @(posedge clk) begin
        left_q[0] <= KfShiftW'(4 - int'(e0_d3) + int'(inv_shift_d3[0][k]) + int'(gu_d3[i][0]));
        left_q[1] <= KfShiftW'(4 - int'(e1_d3) + int'(inv_shift_d3[1][k]) + int'(gu_d3[i][1]));
      end

      // Undo the scaling of S and of the mantissas, then add the two terms
      logic signed [KfGainW-1:0] term_q [KfMeasW];
      logic signed [KfGainW-1:0] gain_q;

      always_ff @(posedge clk) begin
        for (int j = 0; j < KfMeasW; j++) begin
          term_q[j] <= KfGainW'(prod_p[j]) <<< left_q[j];
        end
      end

      always_ff @(posedge clk) begin
        gain_q <= term_q[0] + term_q[1];
      end

      // Find the exponents of the narrow and the wide mantissa
      logic signed [KfGainW-1:0] gain_d;
      logic [KfExpW-1:0] shift_q;
      logic [KfExpW-1:0] wide_shift_q;

      always_ff @(posedge clk) begin
        gain_d       <= gain_q;
        shift_q      <= kf_mant_shift(gain_q);
        wide_shift_q <= kf_wide_shift(gain_q);
      end

      // Round to a narrow mantissa for the state and a wide one for the covariance
      always_ff @(posedge clk) begin
        kap[i][k]  <= kf_mant(gain_d, shift_q);
        f[i][k]    <= shift_q;
        wide[i][k] <= kf_wide_mant(gain_d, wide_shift_q);
        fw[i][k]   <= wide_shift_q;
      end
    end
  end

endmodule
