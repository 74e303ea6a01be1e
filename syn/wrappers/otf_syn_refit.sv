// Refit stage synthesis wrapper

module otf_syn_refit
  import otf_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic       [1:0][  RadiusW-1:0]                         cfg_ref_radius,
    input  logic       [1:0][         13:0]                         cfg_chi2_cut_rphi,
    input  logic       [1:0][         13:0]                         cfg_chi2_cut_rz,
    input  logic       [1:0][NumLayers-1:0][  HitVarW-1:0]          cfg_hit_var_rphi,
    input  logic       [1:0][NumLayers-1:0][  HitVarW-1:0]          cfg_hit_var_z,
    input  logic       [1:0][NumLayers-1:0][MsBuckets-1:0][MsW-1:0] cfg_ms_rphi,
    input  logic       [1:0][NumLayers-1:0][MsBuckets-1:0][MsW-1:0] cfg_ms_z,
    input  logic                                                    track_in_valid,
    output logic                                                    track_in_ready,
    input  track_t                                                  track_in_trk,
    output logic                                                    track_out_valid,
    input  logic                                                    track_out_ready,
    output track_t                                                  track_out_trk,
    output logic                                                    refit_valid,
    output refit_cmd_t                                              refit_cmd,
    output stat_t                                                   stat,
    output logic                                                    idle
);

  otf_cfg_if cfg_if ();
  otf_track_if track_in_if ();
  otf_track_if track_out_if ();
  otf_refit_if refit_if ();

  // Configuration fields read by the unit, the rest tied off
  assign cfg_if.enable = 1'b0;
  assign cfg_if.active_bank = 1'b0;
  assign cfg_if.blk_layer = '0;
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      cfg_if.bank[b] = '0;
      cfg_if.bank[b].ref_radius = cfg_ref_radius[b];
      cfg_if.bank[b].chi2_cut_rphi = cfg_chi2_cut_rphi[b];
      cfg_if.bank[b].chi2_cut_rz = cfg_chi2_cut_rz[b];
      cfg_if.bank[b].hit_var_rphi = cfg_hit_var_rphi[b];
      cfg_if.bank[b].hit_var_z = cfg_hit_var_z[b];
      cfg_if.bank[b].ms_rphi = cfg_ms_rphi[b];
      cfg_if.bank[b].ms_z = cfg_ms_z[b];
    end
  end

  // Tracks in and out
  assign track_in_if.valid = track_in_valid;
  assign track_in_if.trk = track_in_trk;
  assign track_in_ready = track_in_if.ready;
  assign track_out_valid = track_out_if.valid;
  assign track_out_trk = track_out_if.trk;
  assign track_out_if.ready = track_out_ready;

  // Refit commands out
  assign refit_valid = refit_if.valid;
  assign refit_cmd = refit_if.cmd;

  otf_refit u_refit (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg_if),
      .track_in (track_in_if),
      .track_out(track_out_if),
      .refit    (refit_if),
      .stat     (stat),
      .idle     (idle)
  );

endmodule
