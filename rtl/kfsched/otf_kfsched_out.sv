// Track output arbiter of the Kalman scheduler

module otf_kfsched_out
  import otf_pkg::*;
#(
    parameter int unsigned NUM_WORKERS = 6,
    parameter int unsigned FIFO_DEPTH = 2,
    localparam int unsigned LaneW = (NUM_WORKERS > 1) ? $clog2(NUM_WORKERS) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic   [NUM_WORKERS-1:0] lane_valid,
    input  track_t [NUM_WORKERS-1:0] lane_track,
    output logic   [NUM_WORKERS-1:0] lane_ready,

    otf_track_if.src track,

    output logic idle
);

  logic [LaneW-1:0] next_q;
  logic [NUM_WORKERS-1:0] grant;
  logic fifo_full;
  logic fifo_valid;
  logic take;
  logic [LaneW-1:0] grant_lane;

  // Round robin from the lane after the last one served
  always_comb begin
    grant = '0;
    grant_lane = '0;
    for (int unsigned n = 0; n < NUM_WORKERS; n++) begin
      int unsigned w;
      w = int'(next_q) + n;
      if (w >= NUM_WORKERS) w = w - NUM_WORKERS;
      if (lane_valid[w] && (grant == '0)) begin
        grant[w]   = 1'b1;
        grant_lane = LaneW'(w);
      end
    end
  end

  assign take = (grant != '0) && !fifo_full;
  assign lane_ready = take ? grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (take) begin
      next_q <= (grant_lane == LaneW'(NUM_WORKERS - 1)) ? '0 : grant_lane + LaneW'(1);
    end
  end

  otf_kfsched_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (take),
      .push_data(lane_track[grant_lane]),
      .full     (fifo_full),
      .valid    (fifo_valid),
      .data     (track.trk),
      .pop      (track.valid && track.ready)
  );

  assign track.valid = fifo_valid;
  assign idle = !fifo_valid;

endmodule
