// Refit decisions from the refit stage to the scheduler

interface otf_refit_if;
  import otf_pkg::*;

  logic valid;
  refit_cmd_t cmd;

  modport src(output valid, cmd);
  modport dst(input valid, cmd);
endinterface
