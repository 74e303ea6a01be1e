// Refit stage checks

module otf_refit_checks
  import otf_pkg::*;
#(
    parameter int unsigned LATENCY = 34,
    parameter int unsigned SLOTS   = 64
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input track_t            in_trk,
    input logic       [13:0] cut_rphi,
    input logic       [13:0] cut_rz,
    input logic              out_valid,
    input logic              out_ready,
    input track_t            out_trk,
    input logic              cmd_valid,
    input refit_cmd_t        cmd,
    input logic              idle
);

  localparam int unsigned PtrW = $clog2(SLOTS);
  localparam int unsigned CountW = PtrW + 1;
  localparam logic [15:0] Chi2WordMax = 16'd16383;

  logic take;
  logic sent;
  logic eligible;
  logic [LATENCY-1:0] taken_q;
  track_t track_q[LATENCY];
  logic eligible_q[LATENCY];
  track_t forward_q[SLOTS];
  logic [PtrW-1:0] forward_rd_q;
  logic [PtrW-1:0] forward_wr_q;
  logic [CountW-1:0] forward_count_q;
  logic [7:0] pending_q;
  track_t due;
  logic forward;

  assign take = in_valid && in_ready;
  assign sent = out_valid && out_ready;

  // Select's chi-square rule on the incoming track
  always_comb begin
    logic [15:0] chi2_rphi;
    logic [15:0] chi2_rz;
    chi2_rphi = (in_trk.state.chi2_rphi > Chi2WordMax) ? Chi2WordMax : in_trk.state.chi2_rphi;
    chi2_rz = (in_trk.state.chi2_rz > Chi2WordMax) ? Chi2WordMax : in_trk.state.chi2_rz;
    eligible = (in_trk.layer_mask == '1) && !in_trk.refit &&
        ((chi2_rphi > {2'b0, cut_rphi}) || (chi2_rz > {2'b0, cut_rz}));
  end

  // Follow every track to its command
  always_ff @(posedge clk) begin
    if (!rst_n) taken_q <= '0;
    else taken_q <= {taken_q[LATENCY-2:0], take};
  end

  always_ff @(posedge clk) begin
    track_q[0] <= in_trk;
    eligible_q[0] <= eligible;
    for (int s = 1; s < LATENCY; s++) begin
      track_q[s] <= track_q[s-1];
      eligible_q[s] <= eligible_q[s-1];
    end
  end

  assign due = track_q[LATENCY-1];
  assign forward = cmd_valid && !cmd.refit;

  // Forwarded tracks in order
  always_ff @(posedge clk) begin
    if (forward) forward_q[forward_wr_q] <= due;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_rd_q <= '0;
      forward_wr_q <= '0;
      forward_count_q <= '0;
      pending_q <= '0;
    end else begin
      if (forward) forward_wr_q <= forward_wr_q + 1'b1;
      if (sent) forward_rd_q <= forward_rd_q + 1'b1;
      forward_count_q <= forward_count_q + CountW'(forward) - CountW'(sent);
      pending_q <= pending_q + 8'(take) - 8'(cmd_valid);
    end
  end

  // One command per track, at the fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid == taken_q[LATENCY-1])
  else $error("refit: command out of step with its track");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> (cmd.lane == due.lane) && (cmd.entry == due.entry))
  else $error("refit: command names another lane or entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd.refit |-> eligible_q[LATENCY-1])
  else $error("refit: refit requested for a track that is not eligible");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd.refit |-> cmd.drop_layer == '0)
  else $error("refit: release with a drop layer");

  // Output handshake and order
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_trk
  ))
  else $error("refit: output track withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n) sent |-> forward_count_q != '0)
  else $error("refit: output track without a release");

  assert property (@(posedge clk) disable iff (!rst_n) sent |-> out_trk == forward_q[forward_rd_q])
  else $error("refit: output track differs from the forwarded one");

  // Occupancy and idle
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(pending_q) + 32'(forward_count_q) <= SLOTS)
  else $error("refit: more tracks held than slots");

  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> (pending_q == '0) && (forward_count_q == '0))
  else $error("refit: idle while a track is held");

endmodule

bind otf_refit otf_refit_checks #(
    .LATENCY(otf_refit_pkg::RefitLatency),
    .SLOTS  (otf_refit_pkg::RefitSlots)
) u_checks (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (track_in.valid),
    .in_ready (track_in.ready),
    .in_trk   (track_in.trk),
    .cut_rphi (cfg.bank[track_in.trk.bank].chi2_cut_rphi),
    .cut_rz   (cfg.bank[track_in.trk.bank].chi2_cut_rz),
    .out_valid(track_out.valid),
    .out_ready(track_out.ready),
    .out_trk  (track_out.trk),
    .cmd_valid(refit.valid),
    .cmd      (refit.cmd),
    .idle     (idle)
);
