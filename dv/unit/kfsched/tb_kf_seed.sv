// Seed model for the scheduler testbench

module otf_kf_seed
  import otf_pkg::*;
(
    input  logic      [ColW-1:0] col,
    input  logic      [RowW-1:0] row,
    input  bank_cfg_t            cfg,
    output kf_state_t            state
);

  // Mark the parameters with the bin so that the stub worker can derive its increments
  always_comb begin
    state = '0;
    state.par[0] = KfParW'(col);
    state.par[1] = KfParW'(row);
    state.cov[0] = cfg.seed_cov[0];
  end

endmodule
