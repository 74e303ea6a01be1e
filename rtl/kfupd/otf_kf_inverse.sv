// Kalman innovation inverse

module otf_kf_inverse
  import otf_pkg::*;
  import otf_kf_pkg::*;
(
    input  logic                      clk,
    input  logic signed [   KfSW-1:0] s00,
    input  logic signed [   KfSW-1:0] s01,
    input  logic signed [   KfSW-1:0] s11,
    input  logic signed [ KfExpW-1:0] scale0,
    input  logic signed [ KfExpW-1:0] scale1,
    output logic signed [KfMantW-1:0] inv00,
    output logic signed [KfMantW-1:0] inv01,
    output logic signed [KfMantW-1:0] inv11,
    output logic signed [ KfExpW-1:0] e0,
    output logic signed [ KfExpW-1:0] e1,
    output logic        [ KfExpW-1:0] n,
    output logic                      sat
);

  localparam int unsigned MW = KfMantW;
  localparam int unsigned YW = 20;
  localparam int unsigned TW = 28;

  // Variable shift right (or left for a negative amount)
  function automatic logic signed [KfGainW-1:0] shf(input logic signed [KfGainW-1:0] x,
                                                    input int amount);
    return (amount >= 0) ? (x >>> amount) : (x <<< (-amount));
  endfunction

  // Scale S so that its diagonal has 25 or 26 bits
  logic signed [KfGainW-1:0] c_raw;
  logic signed [MW-1:0] a_q;
  logic signed [MW-1:0] b_q;
  logic signed [MW-1:0] c_q;
  logic signed [KfExpW-1:0] h0_q;
  logic signed [KfExpW-1:0] h1_q;
  logic c_flag_q;

  assign c_raw = shf(KfGainW'(s01), int'(scale0) + int'(scale1));

  always_ff @(posedge clk) begin
    a_q <= MW'(shf(KfGainW'(s00), 2 * int'(scale0)));
    b_q <= MW'(shf(KfGainW'(s11), 2 * int'(scale1)));
    c_q <= MW'(kf_clamp(c_raw, MW));
    c_flag_q <= kf_over(c_raw, MW);
    h0_q <= scale0;
    h1_q <= scale1;
  end

  // Form the determinant of the scaled matrix
  logic signed [2*MW:0] ab_p;
  logic signed [2*MW:0] cc_p;
  logic signed [KfDetW-1:0] det_raw;
  logic signed [KfDetW-1:0] det_q;
  logic flag_d3;
  logic flag_q4;

  otf_kf_mul #(
      .AW(MW),
      .BW(MW),
      .CW(2)
  ) u_ab (
      .clk(clk),
      .a  (a_q),
      .b  (b_q),
      .c  (2'sd0),
      .p  (ab_p)
  );

  otf_kf_mul #(
      .AW(MW),
      .BW(MW),
      .CW(2)
  ) u_cc (
      .clk(clk),
      .a  (c_q),
      .b  (c_q),
      .c  (2'sd0),
      .p  (cc_p)
  );

  otf_kf_delay #(
      .W(1),
      .N(2)
  ) u_cflag_d (
      .clk(clk),
      .d  (c_flag_q),
      .q  (flag_d3)
  );

  assign det_raw = KfDetW'(ab_p) - KfDetW'(cc_p);

  always_ff @(posedge clk) begin
    det_q   <= (det_raw < 1) ? KfDetW'(1) : det_raw;
    flag_q4 <= flag_d3 || (det_raw < 1);
  end

  // Normalise the determinant to a 26-bit mantissa
  logic [KfExpW-1:0] n_q5;
  logic signed [KfDetW-1:0] det_q5;
  logic signed [MW-1:0] md_q6;
  logic [KfExpW-1:0] n_q6;

  always_ff @(posedge clk) begin
    n_q5   <= KfExpW'(kf_bitlen(KfGainW'(det_q)));
    det_q5 <= det_q;
  end

  always_ff @(posedge clk) begin
    md_q6 <= MW'(shf(KfGainW'(det_q5), int'(n_q5) - 26));
    n_q6  <= n_q5;
  end

  // Look up the seed of the reciprocal
  logic [17:0] y0_rom;
  logic [17:0] q0_rom;
  logic [17:0] y0_q7;
  logic [17:0] q0_q7;
  logic signed [MW-1:0] md_q7;

  otf_kf_recip_rom u_rom (
      .idx(md_q6[24:18]),
      .y0 (y0_rom),
      .q0 (q0_rom)
  );

  always_ff @(posedge clk) begin
    y0_q7 <= y0_rom;
    q0_q7 <= q0_rom;
    md_q7 <= md_q6;
  end

  // Take the first Newton step from the table
  logic signed [38:0] nq_p;
  logic [17:0] y0_d9;
  logic signed [MW-1:0] md_d9;
  logic signed [YW-1:0] y1;

  otf_kf_mul #(
      .AW(19),
      .BW(19),
      .CW(17)
  ) u_newton1 (
      .clk(clk),
      .a  ($signed({1'b0, md_q7[25:8]})),
      .b  ($signed({1'b0, q0_q7})),
      .c  (17'(1 << 15)),
      .p  (nq_p)
  );

  otf_kf_delay #(
      .W(18 + MW),
      .N(2)
  ) u_newton1_d (
      .clk(clk),
      .d  ({y0_q7, md_q7}),
      .q  ({y0_d9, md_d9})
  );

  assign y1 = (YW'(y0_d9) <<< 1) - YW'(nq_p >>> 16);

  // Take the second Newton step at full width
  logic signed [MW+YW:0] my_p;
  logic signed [ YW-1:0] y1_d11;
  logic signed [ TW-1:0] t;

  otf_kf_mul #(
      .AW(MW),
      .BW(YW),
      .CW(2)
  ) u_newton2 (
      .clk(clk),
      .a  (md_d9),
      .b  (y1),
      .c  (2'sd0),
      .p  (my_p)
  );

  otf_kf_delay #(
      .W(YW),
      .N(2)
  ) u_y1_d (
      .clk(clk),
      .d  (y1),
      .q  (y1_d11)
  );

  assign t = TW'(((KfGainW'(1) <<< 44) + (KfGainW'(1) <<< 16) - KfGainW'(my_p)) >>> 17);

  logic signed [TW+YW:0] y2_p;
  logic signed [KfGainW-1:0] y2_raw;
  logic signed [MW-1:0] y2;

  otf_kf_mul #(
      .AW(TW),
      .BW(YW),
      .CW(19)
  ) u_y2 (
      .clk(clk),
      .a  (t),
      .b  (y1_d11),
      .c  (19'(1 << 17)),
      .p  (y2_p)
  );

  assign y2_raw = KfGainW'(y2_p >>> 18);
  assign y2 = (y2_raw > KfGainW'((1 << 26) - 1)) ? MW'((1 << 26) - 1) : MW'(y2_raw);

  // Scale the adjugate by the reciprocal
  logic signed [MW-1:0] a_d13;
  logic signed [MW-1:0] b_d13;
  logic signed [MW-1:0] c_d13;
  logic signed [MW:0] c_neg;
  logic signed [2*MW:0] inv00_p;
  logic signed [2*MW:0] inv11_p;
  logic signed [2*MW+1:0] inv01_p;

  otf_kf_delay #(
      .W(3 * MW),
      .N(12)
  ) u_adj_d (
      .clk(clk),
      .d  ({a_q, b_q, c_q}),
      .q  ({a_d13, b_d13, c_d13})
  );

  assign c_neg = -(MW + 1)'(c_d13);

  otf_kf_mul #(
      .AW(MW),
      .BW(MW),
      .CW(27)
  ) u_inv00 (
      .clk(clk),
      .a  (b_d13),
      .b  (y2),
      .c  (27'(1 << 25)),
      .p  (inv00_p)
  );

  otf_kf_mul #(
      .AW(MW),
      .BW(MW),
      .CW(27)
  ) u_inv11 (
      .clk(clk),
      .a  (a_d13),
      .b  (y2),
      .c  (27'(1 << 25)),
      .p  (inv11_p)
  );

  otf_kf_mul #(
      .AW(MW + 1),
      .BW(MW),
      .CW(27)
  ) u_inv01 (
      .clk(clk),
      .a  (c_neg),
      .b  (y2),
      .c  (27'(1 << 25)),
      .p  (inv01_p)
  );

  // Register the inverse with its exponents
  logic [KfExpW-1:0] n_d15;
  logic signed [KfExpW-1:0] h0_d15;
  logic signed [KfExpW-1:0] h1_d15;
  logic flag_d15;

  otf_kf_delay #(
      .W(KfExpW),
      .N(9)
  ) u_n_d (
      .clk(clk),
      .d  (n_q6),
      .q  (n_d15)
  );

  otf_kf_delay #(
      .W(2 * KfExpW),
      .N(14)
  ) u_h_d (
      .clk(clk),
      .d  ({h0_q, h1_q}),
      .q  ({h0_d15, h1_d15})
  );

  otf_kf_delay #(
      .W(1),
      .N(11)
  ) u_flag_d (
      .clk(clk),
      .d  (flag_q4),
      .q  (flag_d15)
  );

  always_ff @(posedge clk) begin
    inv00 <= MW'(inv00_p >>> 26);
    inv11 <= MW'(inv11_p >>> 26);
    inv01 <= MW'(inv01_p >>> 26);
    e0 <= h0_d15;
    e1 <= h1_d15;
    n <= n_d15;
    sat <= flag_d15;
  end

endmodule
