// Kalman scheduler

module otf_kfsched
  import otf_pkg::*;
  import otf_kfsched_pkg::*;
#(
    parameter int unsigned NUM_WORKERS = 6,
    parameter int unsigned NUM_ENTRIES = 256,
    parameter int unsigned NUM_EVENTS = 4,
    parameter int unsigned WORKER_LATENCY = 48,
    parameter int unsigned MAX_BURST = MaxBurst,
    parameter int unsigned NUM_COLS = 32,
    parameter int unsigned NUM_ROWS = 64,
    parameter bit FIT_D0 = 1'b0
) (
    input logic clk,
    input logic rst_n,

    otf_cfg_if.unit  cfg,
    otf_cand_if.dst  cand,
    otf_kf_if.sched  kf   [NUM_WORKERS],
    otf_track_if.src track,

    output logic idle
);

  localparam int unsigned LaneW = (NUM_WORKERS > 1) ? $clog2(NUM_WORKERS) : 1;
  localparam int unsigned MaxLaneEntries = (NUM_ENTRIES + NUM_WORKERS - 1) / NUM_WORKERS;
  localparam int unsigned EntryW = (MaxLaneEntries > 1) ? $clog2(MaxLaneEntries) : 1;

  // Admission to lanes
  logic commit_valid;
  logic [LaneW-1:0] commit_lane;
  kfs_commit_t commit;
  kfs_layer_hits_t [NumLayers-1:0] commit_hits;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(NUM_EVENTS+1)-1:0] events_held;
  logic hit_dropped;
  logic choose_valid;
  logic [$clog2(NUM_ENTRIES+1)-1:0] choose_free;
  /* verilator lint_on UNUSEDSIGNAL */
  logic admit_idle;

  // Lane outputs
  logic [NUM_WORKERS-1:0] lane_valid;
  logic [NUM_WORKERS-1:0] lane_ready;
  track_t [NUM_WORKERS-1:0] lane_track;
  logic [NUM_WORKERS-1:0] lane_idle;
  logic release_valid;
  logic [LaneW-1:0] release_lane;
  logic out_idle;

  logic [1:0][KfParMax-1:0][KfCovW-1:0] seed_cov;

  assign seed_cov[0] = cfg.bank[0].seed_cov;
  assign seed_cov[1] = cfg.bank[1].seed_cov;

  otf_kfsched_admit #(
      .NUM_WORKERS(NUM_WORKERS),
      .NUM_ENTRIES(NUM_ENTRIES),
      .NUM_EVENTS (NUM_EVENTS)
  ) u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .cand         (cand),
      .release_valid(release_valid),
      .release_lane (release_lane),
      .leave_valid  (track.valid && track.ready),
      .leave_slot   (track.trk.slot),
      .commit_valid (commit_valid),
      .commit_lane  (commit_lane),
      .commit       (commit),
      .commit_hits  (commit_hits),
      .events_held  (events_held),
      .hit_dropped  (hit_dropped),
      .choose_valid (choose_valid),
      .choose_free  (choose_free),
      .idle         (admit_idle)
  );

  for (genvar w = 0; w < NUM_WORKERS; w++) begin : g_lane
    otf_kfsched_lane #(
        .ENTRIES       (lane_entries(NUM_ENTRIES, NUM_WORKERS, w)),
        .ENTRY_W       (EntryW),
        .WORKER_LATENCY(WORKER_LATENCY),
        .MAX_BURST     (MAX_BURST),
        .NUM_COLS      (NUM_COLS),
        .NUM_ROWS      (NUM_ROWS),
        .FIT_D0        (FIT_D0),
        .LANE_ID       (w)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .seed_cov    (seed_cov),
        .commit_valid(commit_valid && (commit_lane == LaneW'(w))),
        .commit      (commit),
        .commit_hits (commit_hits),
        .kf          (kf[w]),
        .out_valid   (lane_valid[w]),
        .out_ready   (lane_ready[w]),
        .out_track   (lane_track[w]),
        .idle        (lane_idle[w])
    );
  end

  otf_kfsched_out #(
      .NUM_WORKERS(NUM_WORKERS)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .lane_valid   (lane_valid),
      .lane_track   (lane_track),
      .lane_ready   (lane_ready),
      .track        (track),
      .release_valid(release_valid),
      .release_lane (release_lane),
      .idle         (out_idle)
  );

  assign idle = admit_idle && (&lane_idle) && out_idle;

endmodule
