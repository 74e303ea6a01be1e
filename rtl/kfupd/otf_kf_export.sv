// Kalman state to track word fields

module otf_kf_export
  import otf_pkg::*;
  import otf_kf_pkg::*;
#(
    parameter int unsigned NUM_COLS = NumCols,
    parameter int unsigned NUM_ROWS = NumRows,
    parameter bit          FIT_D0   = 1'b0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    // The export reads the parameters, the chi-squares and the flag of the state
    // verilator lint_off UNUSEDSIGNAL
    input  kf_state_t                 state,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [RadiusW-1:0] ref_radius,
    output logic                      out_valid,
    output logic signed [       15:0] qopt,
    output logic signed [       17:0] phi0,
    output logic signed [       15:0] cot_theta,
    output logic signed [       15:0] z0,
    output logic signed [       15:0] d0,
    output logic        [       13:0] chi2_rphi,
    output logic        [       13:0] chi2_rz,
    output logic                      sat,
    output logic        [   ColW-1:0] col,
    output logic        [   RowW-1:0] row,
    output logic                      on_grid,
    output logic signed [   PhiW-1:0] phit
);

  localparam int unsigned StPred = 1;
  localparam int unsigned StFields = StPred + KfPredResLat + 2;
  localparam int ColScale = 3 * NUM_COLS / 2;
  localparam int RowScale = 18 * NUM_ROWS;
  localparam int unsigned GridW = 48;
  localparam int unsigned Chi2WordMax = (1 << 14) - 1;

  if (StFields + 1 != KfExportLatency) begin : g_latency_check
    $error(
        "otf_kf_export: stage plan gives %0d cycles, KfExportLatency is %0d",
        StFields + 1,
        KfExportLatency
    );
  end

  // Valid pipeline
  logic [KfExportLatency:1] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[KfExportLatency-1:1], in_valid};
  end

  assign out_valid = valid_q[KfExportLatency];

  // Register the parts of the state in use
  kf_par_t [KfParMax-1:0] par_q;
  logic [Chi2W-1:0] chi2_rphi_q;
  logic [Chi2W-1:0] chi2_rz_q;
  logic sat_q;
  logic [RadiusW-1:0] rt_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < KfParMax; p++) par_q[p] <= state.par[p];
    chi2_rphi_q <= state.chi2_rphi;
    chi2_rz_q <= state.chi2_rz;
    sat_q <= state.sat;
    rt_q <= ref_radius;
  end

  // Evaluate the helix at the beam line
  logic signed [KfJacW-1:0] h0_unused;
  logic signed [KfJacW-1:0] len_unused;
  logic signed [KfJacW-1:0] lever_unused;
  logic signed [KfJacW-1:0] h1_unused;
  logic signed [KfResW-1:0] rp;
  logic signed [KfResW-1:0] rz;
  logic pred_sat;

  otf_kf_predict #(
      .FIT_D0(FIT_D0),
      .SLOPE (1'b0)
  ) u_predict (
      .clk  (clk),
      .par  (par_q),
      .r    ('0),
      .rt   (rt_q),
      .phi  ('0),
      .z    ('0),
      .h0   (h0_unused),
      .len  (len_unused),
      .lever(lever_unused),
      .h1   (h1_unused),
      .rp   (rp),
      .rz   (rz),
      .sat  (pred_sat)
  );

  // Convert phi0 to radians, multiplying rp by -PIC rather than negating it
  logic signed [KfResW+18:0] phi0_p;
  logic signed [KfResW:0] z0f_d2;
  logic pred_sat_d2;

  otf_kf_mul #(
      .AW(KfResW),
      .BW(18),
      .CW(27)
  ) u_phi0 (
      .clk(clk),
      .a  (rp),
      .b  (-18'(KfPic)),
      .c  (27'(1 << 25)),
      .p  (phi0_p)
  );

  otf_delay #(
      .W(KfResW + 2),
      .N(2)
  ) u_z0_d (
      .clk(clk),
      .d  ({-(KfResW + 1)'(rz), pred_sat}),
      .q  ({z0f_d2, pred_sat_d2})
  );

  // Form the fields from the delayed state
  typedef struct packed {
    kf_par_t qopt;
    kf_par_t phit;
    kf_par_t cot;
    kf_par_t d0;
    logic [Chi2W-1:0] chi2_rphi;
    logic [Chi2W-1:0] chi2_rz;
    logic sat;
  } fields_t;

  fields_t fields_q;
  fields_t state_d;
  logic signed [KfGainW-1:0] qopt_raw;
  logic signed [KfGainW-1:0] phi0_raw;
  logic signed [KfGainW-1:0] cot_raw;
  logic signed [KfGainW-1:0] z0_raw;
  logic signed [KfGainW-1:0] d0_raw;
  logic signed [GridW-1:0] col_raw;
  logic signed [GridW-1:0] row_raw;

  assign fields_q = '{
          qopt: par_q[0],
          phit: par_q[1],
          cot: par_q[2],
          d0: FIT_D0 ? par_q[KfParMax-1] : '0,
          chi2_rphi: chi2_rphi_q,
          chi2_rz: chi2_rz_q,
          sat: sat_q
      };

  otf_delay #(
      .W($bits(fields_t)),
      .N(StFields - StPred)
  ) u_state_d (
      .clk(clk),
      .d  (fields_q),
      .q  (state_d)
  );

  assign qopt_raw = kf_rshr(KfGainW'(state_d.qopt), 9);
  assign phi0_raw = KfGainW'(phi0_p >>> 26);
  assign cot_raw  = kf_rshr(KfGainW'(state_d.cot), 9);
  assign z0_raw   = kf_rshr(KfGainW'(z0f_d2), 8);
  assign d0_raw   = kf_rshr(KfGainW'(state_d.d0), 8);
  assign col_raw  = (GridW'(state_d.qopt) * ColScale + (GridW'(1) <<< 24) * NUM_COLS) >>> 25;
  assign row_raw  = (GridW'(state_d.phit) * RowScale + (GridW'(1) <<< 28) * NUM_ROWS) >>> 29;

  always_ff @(posedge clk) begin
    qopt <= 16'(kf_clamp(qopt_raw, 16));
    phi0 <= 18'(kf_clamp(phi0_raw, 18));
    cot_theta <= 16'(kf_clamp(cot_raw, 16));
    z0 <= 16'(kf_clamp(z0_raw, 16));
    d0 <= 16'(kf_clamp(d0_raw, 16));
    chi2_rphi <= (state_d.chi2_rphi > Chi2W'(Chi2WordMax)) ? 14'(Chi2WordMax) : state_d.chi2_rphi[13:0];
    chi2_rz <= (state_d.chi2_rz > Chi2W'(Chi2WordMax)) ? 14'(Chi2WordMax) : state_d.chi2_rz[13:0];
    sat <= state_d.sat || pred_sat_d2 || kf_over(
        qopt_raw, 16
    ) || kf_over(
        phi0_raw, 18
    ) || kf_over(
        cot_raw, 16
    ) || kf_over(
        z0_raw, 16
    ) || kf_over(
        d0_raw, 16
    );
    col <= ColW'(col_raw);
    row <= RowW'(row_raw);
    on_grid <= (col_raw >= 0) && (col_raw < GridW'(NUM_COLS)) && (row_raw >= 0)
        && (row_raw < GridW'(NUM_ROWS));
    phit <= PhiW'(kf_rshr(KfGainW'(state_d.phit), 9));
  end

endmodule
