// Kalman scheduler lane checks

module otf_kfsched_lane_checks
  import otf_pkg::*;
  import otf_kfsched_pkg::*;
#(
    parameter int unsigned ENTRIES = 43,
    parameter int unsigned ENTRY_W = 6,
    parameter int unsigned WORKER_LATENCY = 40,
    parameter int unsigned FLIGHT_W = 7,
    parameter bit HIT_DROP_REFIT = 1'b1,
    parameter int unsigned REFIT_LATENCY = 34,
    parameter int unsigned RETIRE_BOUND = retire_bound(HIT_DROP_REFIT, ENTRIES, WORKER_LATENCY, REFIT_LATENCY),
    parameter int unsigned DECISION_BOUND = first_bound(HIT_DROP_REFIT, ENTRIES, WORKER_LATENCY, REFIT_LATENCY)
) (
    input logic clk,
    input logic rst_n,

    input kfs_status_e [ENTRIES-1:0] status,
    input logic                      commit_valid,
    input logic        [ENTRY_W-1:0] first_free,
    input logic                      leave_valid,
    input logic        [ENTRY_W-1:0] leave_entry,
    input logic                      release_valid,
    input logic        [ENTRY_W-1:0] release_entry,
    input logic                      cmd_valid,
    input logic        [ENTRY_W-1:0] cmd_entry,
    input logic                      decide_valid,
    input logic        [ENTRY_W-1:0] decide_entry,
    input logic                      decide_refit,

    input logic               op_valid,
    input logic               op_retire,
    input logic [ENTRY_W-1:0] op_entry,
    input logic               state_we,
    input logic [ENTRY_W-1:0] state_we_entry,

    input logic req_valid,
    input logic [KfTagW-1:0] req_tag,
    input logic res_valid,
    input logic [KfTagW-1:0] res_tag,
    input logic [FLIGHT_W:0] flight_wr,
    input logic [FLIGHT_W:0] flight_rd,

    input logic out_valid,
    input logic out_ready
);

  localparam int unsigned AgeW = $clog2(RETIRE_BOUND + 2);

  // Expected results, one register per cycle of worker latency
  logic [WORKER_LATENCY-1:0] expect_valid_q;
  logic [WORKER_LATENCY-1:0][KfTagW-1:0] expect_tag_q;
  logic [ENTRIES-1:0][AgeW-1:0] age_q;
  logic [FLIGHT_W:0] flight_used;
  logic commit_valid_q;
  logic [ENTRY_W-1:0] commit_entry_q;
  logic [ENTRIES-1:0] decision_q;
  logic [ENTRIES-1:0] refitted_q;

  // Decisions between their arrival and their effect on the entry, and entries restarted for a refit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decision_q <= '0;
      refitted_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (cmd_valid && (cmd_entry == ENTRY_W'(e))) decision_q[e] <= 1'b1;
        else if (decide_valid && (decide_entry == ENTRY_W'(e))) decision_q[e] <= 1'b0;
        if (status[e] == EntryFree) refitted_q[e] <= 1'b0;
        else if (decide_valid && decide_refit && (decide_entry == ENTRY_W'(e))) refitted_q[e] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) commit_valid_q <= 1'b0;
    else commit_valid_q <= commit_valid;
    commit_entry_q <= first_free;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[WORKER_LATENCY-2:0], req_valid};
    end
    expect_tag_q <= {expect_tag_q[WORKER_LATENCY-2:0], req_tag};
  end

  // Count the cycles each entry has been held, except while its track waits for the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (status[e] == EntryFree) age_q[e] <= '0;
        else if (!(out_valid && !out_ready) && (age_q[e] <= AgeW'(RETIRE_BOUND))) age_q[e] <= age_q[e] + 1'b1;
      end
    end
  end

  assign flight_used = flight_wr - flight_rd;

  // Ownership
  a_own_commit :
  assert property (@(posedge clk) !rst_n || !commit_valid || (status[first_free] == EntryFree))
  else $error("kfsched lane: entry %0d committed while owned", first_free);

  a_own_leave :
  assert property (@(posedge clk) !rst_n || !leave_valid || (status[leave_entry] == EntryRetire))
  else $error("kfsched lane: track of entry %0d taken while not retiring", leave_entry);

  a_own_release :
  assert property (@(posedge clk) !rst_n || !release_valid
      || (status[release_entry] == (HIT_DROP_REFIT ? EntryWait : EntryRetire)))
  else $error("kfsched lane: entry %0d released while not waiting for it", release_entry);

  // Refit decisions: one per track, for an entry whose track has left
  a_cmd_wait :
  assert property (@(posedge clk) !rst_n || !cmd_valid || ((status[cmd_entry] == EntryWait) && !decision_q[cmd_entry]))
  else $error("kfsched lane: decision for entry %0d, which has no track waiting for one", cmd_entry);

  a_decide_wait :
  assert property (@(posedge clk) !rst_n || !decide_valid || ((status[decide_entry] == EntryWait)
      && decision_q[decide_entry]))
  else $error("kfsched lane: entry %0d changed while its decision was in flight", decide_entry);

  a_own_next :
  assert property (@(posedge clk) !rst_n || !commit_valid || !commit_valid_q || (first_free != commit_entry_q))
  else $error("kfsched lane: entry %0d committed in two consecutive cycles", first_free);

  a_own_both :
  assert property (@(posedge clk) !rst_n || !commit_valid || !release_valid || (first_free != release_entry))
  else $error("kfsched lane: entry %0d committed and released in one cycle", first_free);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_retire :
    assert property (@(posedge clk) !rst_n || (age_q[e] <= AgeW'(RETIRE_BOUND)))
    else $error("kfsched lane: entry %0d held past %0d cycles", e, RETIRE_BOUND);

    a_decision :
    assert property (@(posedge clk) !rst_n || refitted_q[e] || (age_q[e] <= AgeW'(DECISION_BOUND)))
    else $error("kfsched lane: entry %0d held past %0d cycles before a refit", e, DECISION_BOUND);
  end

  // Results return after the worker latency with their tag
  assert property (@(posedge clk) !rst_n || (res_valid == expect_valid_q[WORKER_LATENCY-1]))
  else $error("kfsched lane: result valid does not follow the request by %0d cycles", WORKER_LATENCY);

  assert property (@(posedge clk) !rst_n || !res_valid || (res_tag == expect_tag_q[WORKER_LATENCY-1]))
  else $error("kfsched lane: result tag differs from its request");

  // A child is never written while its burst is still reading parents
  assert property (@(posedge clk) !rst_n || !(state_we && op_valid && !op_retire && (state_we_entry == op_entry)))
  else $error("kfsched lane: entry %0d written while its burst issues", op_entry);

  // Flight records
  assert property (@(posedge clk) !rst_n || (flight_used <= (FLIGHT_W + 1)'(2 ** FLIGHT_W)))
  else $error("kfsched lane: flight memory overflow");

  assert property (@(posedge clk) !rst_n || !res_valid || (flight_used != '0))
  else $error("kfsched lane: result without a request");

endmodule

bind otf_kfsched_lane otf_kfsched_lane_checks #(
    .ENTRIES       (ENTRIES),
    .ENTRY_W       (ENTRY_W),
    .WORKER_LATENCY(WORKER_LATENCY),
    .FLIGHT_W      (FlightAddrW),
    .HIT_DROP_REFIT(HIT_DROP_REFIT),
    .REFIT_LATENCY (REFIT_LATENCY)
) u_checks (
    .clk           (clk),
    .rst_n         (rst_n),
    .status        (status),
    .commit_valid  (commit_valid),
    .first_free    (first_free),
    .leave_valid   (leave_valid),
    .leave_entry   (hold_entry),
    .release_valid (release_valid),
    .release_entry (HIT_DROP_REFIT ? decide_entry : hold_entry),
    .cmd_valid     (cmd_valid),
    .cmd_entry     (cmd_entry),
    .decide_valid  (decide_valid),
    .decide_entry  (decide_entry),
    .decide_refit  (decide_refit),
    .op_valid      (op_valid_q),
    .op_retire     (op_retire_q),
    .op_entry      (op_entry_q),
    .state_we      (wr_valid_q),
    .state_we_entry(ENTRY_W'(wr_addr_q >> LocW)),
    .req_valid     (kf.req_valid),
    .req_tag       (kf.req.tag),
    .res_valid     (kf.res_valid),
    .res_tag       (kf.res.tag),
    .flight_wr     (flight_wr_q),
    .flight_rd     (flight_rd_q),
    .out_valid     (out_valid),
    .out_ready     (out_ready)
);
