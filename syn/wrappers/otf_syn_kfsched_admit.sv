// Scheduler admission layout wrapper

module otf_syn_kfsched_admit
  import otf_pkg::*;
  import otf_kfsched_pkg::*;
#(
    parameter  int unsigned NUM_WORKERS = NumWorkers,
    parameter  int unsigned NUM_ENTRIES = 64,
    parameter  int unsigned NUM_EVENTS  = NumEventsInFlight,
    localparam int unsigned LaneW       = (NUM_WORKERS > 1) ? $clog2(NUM_WORKERS) : 1
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         cand_valid,
    output logic                                         cand_ready,
    input  cand_beat_t                                   cand_beat,
    input  logic                                         release_valid,
    input  logic            [      LaneW-1:0]            release_lane,
    input  logic            [NUM_WORKERS-1:0]            lane_issue,
    input  logic            [NUM_WORKERS-1:0]            lane_refit,
    input  logic            [NUM_WORKERS-1:0][StepW-1:0] lane_refit_steps,
    input  logic                                         leave_valid,
    input  logic            [      SlotW-1:0]            leave_slot,
    output logic            [NUM_WORKERS-1:0]            choose_lanes,
    output logic            [NUM_WORKERS-1:0]            commit_lanes,
    output kfs_commit_t                                  commit,
    output kfs_layer_hits_t [  NumLayers-1:0]            commit_hits,
    output logic                                         admit_idle
);

  otf_cand_if cand_if ();

  // Candidates in
  assign cand_if.valid = cand_valid;
  assign cand_if.beat = cand_beat;
  assign cand_ready = cand_if.ready;

  // The outputs that only the checkers observe are left open, as in the unit
  otf_kfsched_admit #(
      .NUM_WORKERS(NUM_WORKERS),
      .NUM_ENTRIES(NUM_ENTRIES),
      .NUM_EVENTS (NUM_EVENTS)
  ) u_admit (
      .clk             (clk),
      .rst_n           (rst_n),
      .cand            (cand_if),
      .release_valid   (release_valid),
      .release_lane    (release_lane),
      .lane_issue      (lane_issue),
      .lane_refit      (lane_refit),
      .lane_refit_steps(lane_refit_steps),
      .leave_valid     (leave_valid),
      .leave_slot      (leave_slot),
      .choose_lanes    (choose_lanes),
      .commit_lanes    (commit_lanes),
      .commit_valid    (),
      .commit_lane     (),
      .commit          (commit),
      .commit_hits     (commit_hits),
      .events_held     (),
      .hit_dropped     (),
      .choose_valid    (),
      .choose_free     (),
      .lane_work       (),
      .idle            (admit_idle)
  );

endmodule
