// Kalman seed state from a Hough bin

module otf_kf_seed
  import otf_pkg::*;
  import otf_kf_pkg::*;
#(
    parameter int unsigned NUM_COLS = NumCols,
    parameter int unsigned NUM_ROWS = NumRows,
    parameter bit          FIT_D0   = 1'b0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic      [    ColW-1:0]             col,
    input  logic      [    RowW-1:0]             row,
    input  logic      [KfParMax-1:0][KfCovW-1:0] seed_cov,
    output logic                                 out_valid,
    output kf_state_t                            state
);

  localparam int unsigned NP = FIT_D0 ? KfParMax : KfParBase;
  localparam int QHalf = int'((64'd1 << 25) / (3 * NUM_COLS) + (((64'd1 << 25) % (3 * NUM_COLS)) * 2 >= 3 * NUM_COLS));
  localparam int PHalf = int'((64'd1 << 29) / (36 * NUM_ROWS) + (((64'd1 << 29) % (36 * NUM_ROWS)) * 2 >= 36 * NUM_ROWS));
  localparam int unsigned BinW = 12;
  // A register value above the largest s27 element would read as a negative variance
  localparam logic [KfCovW-1:0] SeedVarMax = {1'b0, {(KfCovW - 1) {1'b1}}};

  // Register the bin and the seed variances
  logic valid_q;
  logic signed [BinW-1:0] col_off_q;
  logic signed [BinW-1:0] row_off_q;
  logic [KfParMax-1:0][KfCovW-1:0] seed_cov_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= 1'b0;
    else valid_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    col_off_q  <= BinW'(2 * int'(col) + 1 - int'(NUM_COLS));
    row_off_q  <= BinW'(2 * int'(row) + 1 - int'(NUM_ROWS));
    seed_cov_q <= seed_cov;
  end

  // Place the state at the bin centre
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= valid_q;
  end

  always_ff @(posedge clk) begin
    state <= '0;
    state.par[0] <= KfParW'(col_off_q * QHalf);
    state.par[1] <= KfParW'(row_off_q * PHalf);
    for (int p = 0; p < NP; p++) begin
      state.cov[kf_tri(p, p)] <= seed_cov_q[p][KfCovW-1] ? SeedVarMax : seed_cov_q[p];
    end
  end

endmodule
