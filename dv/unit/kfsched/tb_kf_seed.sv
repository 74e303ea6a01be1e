// Seed model for the scheduler testbench

module otf_kf_seed
  import otf_pkg::*;
#(
    parameter int unsigned NUM_COLS = 32,
    parameter int unsigned NUM_ROWS = 64,
    parameter bit FIT_D0 = 1'b0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  logic      [    ColW-1:0]         col,
    input  logic      [    RowW-1:0]         row,
    input  logic      [KfParMax-1:0][KfCovW-1:0] seed_cov,
    output logic                             out_valid,
    output kf_state_t                        state
);

  localparam int QStep = 349525;
  localparam int PhiStep = 233017;
  localparam int unsigned NumPar = FIT_D0 ? 5 : 4;
  localparam int unsigned Diagonal[5] = '{0, 5, 9, 12, 14};

  logic [1:0] valid_q;
  kf_state_t stage_q[2];

  // Place the state at the centre of the bin
  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[0], in_valid};
    stage_q[0] <= '0;
    stage_q[0].par[0] <= KfParW'((2 * int'(col) + 1 - int'(NUM_COLS)) * QStep);
    stage_q[0].par[1] <= KfParW'((2 * int'(row) + 1 - int'(NUM_ROWS)) * PhiStep);
    for (int unsigned p = 0; p < NumPar; p++) stage_q[0].cov[Diagonal[p]] <= seed_cov[p];
    stage_q[1] <= stage_q[0];
  end

  assign out_valid = valid_q[1];
  assign state = stage_q[1];

endmodule
