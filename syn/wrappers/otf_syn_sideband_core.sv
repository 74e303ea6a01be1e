// Sideband core synthesis wrapper

module otf_syn_sideband_core
  import otf_pkg::*, otf_sideband_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic      [                1:0][   SbSides-1:0] cfg_sb_enable,
    input  logic      [                1:0][SbTimeoutW-1:0] cfg_sb_timeout,
    input  logic      [                1:0][   SbQoptW-1:0] cfg_sb_tol_qopt,
    input  logic      [                1:0][    SbPhiW-1:0] cfg_sb_tol_phi0,
    input  logic      [                1:0][    SbCotW-1:0] cfg_sb_tol_cot,
    input  logic      [                1:0][      SbZW-1:0] cfg_sb_tol_z0,
    input  logic                                            in_valid,
    output logic                                            in_ready,
    input  logic      [           OutW-1:0]                 in_word,
    input  logic                                            in_bank,
    output logic                                            out_valid,
    input  logic                                            out_ready,
    output logic      [           OutW-1:0]                 out_word,
    output logic                                            out_bank,
    output logic      [        SbSides-1:0][       SbW-1:0] tx_data,
    output logic      [        SbSides-1:0]                 tx_valid,
    output logic      [        SbSides-1:0]                 tx_last,
    input  logic      [        SbSides-1:0][       SbW-1:0] rx_data,
    input  logic      [        SbSides-1:0]                 rx_valid,
    input  logic      [        SbSides-1:0]                 rx_last,
    output stat_t                                           stat,
    output logic                                            idle,
    output logic                                            list_valid_lo,
    output sb_track_t                                       list_beat_lo,
    output logic      [$clog2(SbCap+1)-1:0]                 hold_count_lo,
    output sb_track_t [          SbCap-1:0]                 hold_tracks_lo,
    input  logic                                            match_valid_lo,
    input  logic      [       SbIndexW-1:0]                 match_index_lo,
    input  logic      [          SbCap-1:0]                 match_hit_lo,
    input  logic      [          SbCap-1:0]                 match_theirs_lo,
    output logic                                            list_valid_hi,
    output sb_track_t                                       list_beat_hi,
    output logic      [$clog2(SbCap+1)-1:0]                 hold_count_hi,
    output sb_track_t [          SbCap-1:0]                 hold_tracks_hi,
    input  logic                                            match_valid_hi,
    input  logic      [       SbIndexW-1:0]                 match_index_hi,
    input  logic      [          SbCap-1:0]                 match_hit_hi,
    input  logic      [          SbCap-1:0]                 match_theirs_hi,
    output logic      [       SbIndexW-1:0]                 list_index,
    output logic      [        SbQoptW-1:0]                 tol_qopt,
    output logic      [         SbPhiW-1:0]                 tol_phi0,
    output logic      [         SbCotW-1:0]                 tol_cot,
    output logic      [           SbZW-1:0]                 tol_z0
);

  otf_cfg_if cfg_if ();
  otf_word_if in_if ();
  otf_word_if out_if ();
  otf_sb_if tx_if[SbSides] ();
  otf_sb_if rx_if[SbSides] ();

  // Configuration fields read by the unit, the rest tied off
  assign cfg_if.enable = 1'b0;
  assign cfg_if.active_bank = 1'b0;
  assign cfg_if.blk_layer = '0;
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      cfg_if.bank[b] = '0;
      cfg_if.bank[b].sb_enable = cfg_sb_enable[b];
      cfg_if.bank[b].sb_timeout = cfg_sb_timeout[b];
      cfg_if.bank[b].sb_tol_qopt = cfg_sb_tol_qopt[b];
      cfg_if.bank[b].sb_tol_phi0 = cfg_sb_tol_phi0[b];
      cfg_if.bank[b].sb_tol_cot = cfg_sb_tol_cot[b];
      cfg_if.bank[b].sb_tol_z0 = cfg_sb_tol_z0[b];
    end
  end

  // Words from egress and to the vertex finder
  assign in_if.valid = in_valid;
  assign in_if.word = in_word;
  assign in_if.bank = in_bank;
  assign in_ready = in_if.ready;
  assign out_valid = out_if.valid;
  assign out_word = out_if.word;
  assign out_bank = out_if.bank;
  assign out_if.ready = out_ready;

  // Sideband links
  for (genvar side = 0; side < SbSides; side++) begin : g_side
    assign tx_data[side] = tx_if[side].data;
    assign tx_valid[side] = tx_if[side].valid;
    assign tx_last[side] = tx_if[side].last;
    assign rx_if[side].data = rx_data[side];
    assign rx_if[side].valid = rx_valid[side];
    assign rx_if[side].last = rx_last[side];
  end

  // Core, with the connections to the match of each side as ports of their own
  otf_sideband_core u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg_if),
      .in          (in_if),
      .out         (out_if),
      .tx          (tx_if),
      .rx          (rx_if),
      .stat        (stat),
      .idle        (idle),
      .list_valid  ({list_valid_hi, list_valid_lo}),
      .list_beat   ({list_beat_hi, list_beat_lo}),
      .list_index  (list_index),
      .tol_qopt    (tol_qopt),
      .tol_phi0    (tol_phi0),
      .tol_cot     (tol_cot),
      .tol_z0      (tol_z0),
      .hold_count  ({hold_count_hi, hold_count_lo}),
      .hold_tracks ({hold_tracks_hi, hold_tracks_lo}),
      .match_valid ({match_valid_hi, match_valid_lo}),
      .match_index ({match_index_hi, match_index_lo}),
      .match_hit   ({match_hit_hi, match_hit_lo}),
      .match_theirs({match_theirs_hi, match_theirs_lo})
  );

endmodule
