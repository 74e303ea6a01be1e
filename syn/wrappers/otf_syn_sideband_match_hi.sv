// Sideband upper-side match synthesis wrapper

module otf_syn_sideband_match_hi
  import otf_pkg::*, otf_sideband_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  sb_track_t                       in_beat,
    input  logic      [       SbIndexW-1:0] in_index,
    input  logic      [$clog2(SbCap+1)-1:0] hold_count,
    input  sb_track_t [          SbCap-1:0] hold_tracks,
    input  logic      [        SbQoptW-1:0] tol_qopt,
    input  logic      [         SbPhiW-1:0] tol_phi0,
    input  logic      [         SbCotW-1:0] tol_cot,
    input  logic      [           SbZW-1:0] tol_z0,
    output logic                            out_valid,
    output logic      [       SbIndexW-1:0] out_index,
    output logic      [          SbCap-1:0] out_match,
    output logic      [          SbCap-1:0] out_theirs
);

  otf_sideband_match #(
      .SIDE  (SbSideHi),
      .IndexW(SbIndexW)
  ) u_match (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_beat    (in_beat),
      .in_index   (in_index),
      .hold_count (hold_count),
      .hold_tracks(hold_tracks),
      .tol_qopt   (tol_qopt),
      .tol_phi0   (tol_phi0),
      .tol_cot    (tol_cot),
      .tol_z0     (tol_z0),
      .out_valid  (out_valid),
      .out_index  (out_index),
      .out_match  (out_match),
      .out_theirs (out_theirs)
  );

endmodule
