// Sideband duplicate removal with the neighbouring sector chips

module otf_sideband
  import otf_pkg::*, otf_sideband_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
           otf_cfg_if.unit cfg,
           otf_word_if.dst in,
           otf_word_if.src out,
           otf_sb_if.src   tx   [SbSides],
           otf_sb_if.dst   rx   [SbSides],
    output stat_t          stat,
    output logic           idle
);

  localparam int unsigned HoldCountW = $clog2(SbCap + 1);

  logic [SbSides-1:0] list_valid;
  sb_track_t [SbSides-1:0] list_beat;
  logic [SbIndexW-1:0] list_index;
  logic [SbQoptW-1:0] tol_qopt;
  logic [SbPhiW-1:0] tol_phi0;
  logic [SbCotW-1:0] tol_cot;
  logic [SbZW-1:0] tol_z0;
  logic [SbSides-1:0][HoldCountW-1:0] hold_count;
  sb_track_t [SbSides-1:0][SbCap-1:0] hold_tracks;
  logic [SbSides-1:0] match_valid;
  logic [SbSides-1:0][SbIndexW-1:0] match_index;
  logic [SbSides-1:0][SbCap-1:0] match_hit;
  logic [SbSides-1:0][SbCap-1:0] match_theirs;

  // Buffer, send, receive and decide
  otf_sideband_core u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .in          (in),
      .out         (out),
      .tx          (tx),
      .rx          (rx),
      .stat        (stat),
      .idle        (idle),
      .list_valid  (list_valid),
      .list_beat   (list_beat),
      .list_index  (list_index),
      .tol_qopt    (tol_qopt),
      .tol_phi0    (tol_phi0),
      .tol_cot     (tol_cot),
      .tol_z0      (tol_z0),
      .hold_count  (hold_count),
      .hold_tracks (hold_tracks),
      .match_valid (match_valid),
      .match_index (match_index),
      .match_hit   (match_hit),
      .match_theirs(match_theirs)
  );

  // Match the own tracks of each side with the held ones
  // The matches sit beside the core and not in the engine, so that each of the three is laid out on its
  // own, registered on both sides of every connection between them.
  for (genvar side = 0; side < SbSides; side++) begin : g_match
    otf_sideband_match #(
        .SIDE  (side),
        .IndexW(SbIndexW)
    ) u_match (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (list_valid[side]),
        .in_beat    (list_beat[side]),
        .in_index   (list_index),
        .hold_count (hold_count[side]),
        .hold_tracks(hold_tracks[side]),
        .tol_qopt   (tol_qopt),
        .tol_phi0   (tol_phi0),
        .tol_cot    (tol_cot),
        .tol_z0     (tol_z0),
        .out_valid  (match_valid[side]),
        .out_index  (match_index[side]),
        .out_match  (match_hit[side]),
        .out_theirs (match_theirs[side])
    );
  end

endmodule
