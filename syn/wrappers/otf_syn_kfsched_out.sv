// Scheduler output layout wrapper

module otf_syn_kfsched_out
  import otf_pkg::*;
  import otf_kfsched_pkg::*;
#(
    parameter  int unsigned NUM_WORKERS    = NumWorkers,
    parameter  int unsigned NUM_ENTRIES    = 64,
    parameter  bit          HIT_DROP_REFIT = 1'b1,
    localparam int unsigned LaneW          = (NUM_WORKERS > 1) ? $clog2(NUM_WORKERS) : 1,
    localparam int unsigned MaxLaneEntries = (NUM_ENTRIES + NUM_WORKERS - 1) / NUM_WORKERS,
    localparam int unsigned EntryW         = (MaxLaneEntries > 1) ? $clog2(MaxLaneEntries) : 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic       [NUM_WORKERS-1:0] lane_valid,
    input  track_t     [NUM_WORKERS-1:0] lane_track,
    output logic       [NUM_WORKERS-1:0] lane_ready,
    output logic                         track_valid,
    input  logic                         track_ready,
    output track_t                       track_trk,
    input  logic                         refit_valid,
    input  refit_cmd_t                   refit_cmd,
    output logic       [NUM_WORKERS-1:0] cmd_valid,
    output logic       [     EntryW-1:0] cmd_entry,
    output logic                         cmd_refit,
    output logic       [     LayerW-1:0] cmd_drop,
    input  logic       [NUM_WORKERS-1:0] lane_release,
    output logic                         release_valid,
    output logic       [      LaneW-1:0] release_lane,
    output logic                         leave_valid,
    output logic       [      SlotW-1:0] leave_slot,
    input  logic                         admit_idle,
    input  logic       [NUM_WORKERS-1:0] lane_idle,
    output logic                         idle
);

  otf_track_if track_if ();
  logic out_idle;
  logic cmd_valid_q;
  refit_cmd_t cmd_q;

  // Tracks out
  assign track_valid = track_if.valid;
  assign track_trk = track_if.trk;
  assign track_if.ready = track_ready;

  otf_kfsched_out #(
      .NUM_WORKERS(NUM_WORKERS)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .lane_valid(lane_valid),
      .lane_track(lane_track),
      .lane_ready(lane_ready),
      .track     (track_if),
      .idle      (out_idle)
  );

  // The scheduler's own registers and gates between its instances, as written in otf_kfsched

  // Register each decision once before it fans out to the lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else begin
      cmd_valid_q <= HIT_DROP_REFIT && refit_valid;
    end
  end

  always_ff @(posedge clk) begin
    cmd_q <= refit_cmd;
  end

  for (genvar w = 0; w < NUM_WORKERS; w++) begin : g_lane
    assign cmd_valid[w] = cmd_valid_q && (cmd_q.lane == WorkerIdW'(w));
  end

  assign cmd_entry = EntryW'(cmd_q.entry);
  assign cmd_refit = cmd_q.refit;
  assign cmd_drop  = cmd_q.drop_layer;

  // Entry freed in some lane, at most one per cycle
  always_comb begin
    release_lane = '0;
    for (int unsigned w = 0; w < NUM_WORKERS; w++) begin
      if (lane_release[w]) release_lane = release_lane | LaneW'(w);
    end
  end

  assign release_valid = |lane_release;

  // Let an event leave with the first track of its last candidate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leave_valid <= 1'b0;
    end else begin
      leave_valid <= track_if.valid && track_if.ready && !track_if.trk.refit;
    end
  end

  always_ff @(posedge clk) begin
    leave_slot <= track_if.trk.slot;
  end

  assign idle = admit_idle && (&lane_idle) && out_idle && !leave_valid;

endmodule
