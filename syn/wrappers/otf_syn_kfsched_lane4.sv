// Scheduler lane 4 layout wrapper

module otf_syn_kfsched_lane4
  import otf_pkg::*;
  import otf_kfsched_pkg::*;
#(
    parameter  int unsigned NUM_WORKERS    = NumWorkers,
    parameter  int unsigned NUM_ENTRIES    = 64,
    parameter  int unsigned LANE           = 4,
    parameter  int unsigned WORKER_LATENCY = otf_kf_pkg::KfLatency,
    parameter  int unsigned NUM_COLS       = NumCols,
    parameter  int unsigned NUM_ROWS       = NumRows,
    parameter  bit          FIT_D0         = 1'b1,
    localparam int unsigned MaxLaneEntries = (NUM_ENTRIES + NUM_WORKERS - 1) / NUM_WORKERS,
    localparam int unsigned EntryW         = (MaxLaneEntries > 1) ? $clog2(MaxLaneEntries) : 1
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic            [          1:0][KfParMax-1:0][KfCovW-1:0] cfg_seed_cov,
    input  logic                                                      choose_valid,
    input  logic                                                      commit_valid,
    input  kfs_commit_t                                               commit,
    input  kfs_layer_hits_t [NumLayers-1:0]                           commit_hits,
    output logic                                                      kf_req_valid,
    output kf_req_t                                                   kf_req,
    input  logic                                                      kf_res_valid,
    input  kf_res_t                                                   kf_res,
    output logic                                                      out_valid,
    input  logic                                                      out_ready,
    output track_t                                                    out_track,
    input  logic                                                      cmd_valid,
    input  logic            [   EntryW-1:0]                           cmd_entry,
    input  logic                                                      cmd_refit,
    input  logic            [   LayerW-1:0]                           cmd_drop,
    output logic                                                      release_valid,
    output logic                                                      refit_valid,
    output logic            [    StepW-1:0]                           refit_steps,
    output logic                                                      lane_idle
);

  otf_kf_if kf_if ();

  // Worker request and result
  assign kf_req_valid = kf_if.req_valid;
  assign kf_req = kf_if.req;
  assign kf_if.res_valid = kf_res_valid;
  assign kf_if.res = kf_res;

  otf_kfsched_lane #(
      .ENTRIES       (lane_entries(NUM_ENTRIES, NUM_WORKERS, LANE)),
      .ENTRY_W       (EntryW),
      .WORKER_LATENCY(WORKER_LATENCY),
      .NUM_COLS      (NUM_COLS),
      .NUM_ROWS      (NUM_ROWS),
      .FIT_D0        (FIT_D0),
      .REFIT_LATENCY (otf_refit_pkg::RefitLatency),
      .LANE_ID       (LANE)
  ) u_lane (
      .clk          (clk),
      .rst_n        (rst_n),
      .seed_cov     (cfg_seed_cov),
      .choose_valid (choose_valid),
      .commit_valid (commit_valid),
      .commit       (commit),
      .commit_hits  (commit_hits),
      .kf           (kf_if),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_track    (out_track),
      .cmd_valid    (cmd_valid),
      .cmd_entry    (cmd_entry),
      .cmd_refit    (cmd_refit),
      .cmd_drop     (cmd_drop),
      .release_valid(release_valid),
      .refit_valid  (refit_valid),
      .refit_steps  (refit_steps),
      .idle         (lane_idle)
  );

endmodule
