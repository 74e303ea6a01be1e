// Select stage with plain ports

module otf_select_eqy
  import otf_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic       [1:0][    13:0] chi2_cut_rphi,
    input  logic       [1:0][    13:0] chi2_cut_rz,
    input  logic       [1:0][    15:0] qopt_cut,
    input  logic       [1:0][PhiW-1:0] overlap_band,
    input  logic                       track_valid,
    input  logic            [SlotW-1:0] track_slot,
    input  logic          [CandIdW-1:0] track_cand,
    input  logic             [ColW-1:0] track_col,
    input  logic             [RowW-1:0] track_row,
    input  logic                        track_bank,
    input  logic        [NumLayers-1:0] track_layer_mask,
    input  logic                        track_refit,
    input  logic                        track_sat,
    output logic                        track_ready,
    output logic                        ret_valid,
    output retire_t                     ret_ret,
    input  logic                        ret_ready,
    output stat_t                       stat
);
  otf_cfg_if cfg ();
  otf_track_if track ();
  otf_retire_if ret ();

  // Drive the cuts and leave the other settings at zero
  always_comb begin
    cfg.enable = 1'b1;
    cfg.active_bank = 1'b0;
    cfg.blk_layer = '0;
    for (int b = 0; b < 2; b++) begin
      cfg.bank[b] = '0;
      cfg.bank[b].chi2_cut_rphi = chi2_cut_rphi[b];
      cfg.bank[b].chi2_cut_rz = chi2_cut_rz[b];
      cfg.bank[b].qopt_cut = qopt_cut[b];
      cfg.bank[b].overlap_band = overlap_band[b];
    end
  end

  // Drive the fields that select reads itself
  // The state goes only to the export, which the proof keeps as a black box, so its other fields stay zero.
  always_comb begin
    track.valid = track_valid;
    track.trk = '0;
    track.trk.slot = track_slot;
    track.trk.cand = track_cand;
    track.trk.col = track_col;
    track.trk.row = track_row;
    track.trk.bank = track_bank;
    track.trk.layer_mask = track_layer_mask;
    track.trk.refit = track_refit;
    track.trk.state.sat = track_sat;
  end

  assign track_ready = track.ready;
  assign ret_valid = ret.valid;
  assign ret_ret = ret.ret;
  assign ret.ready = ret_ready;

  otf_select #(
      .FIT_D0(1'b1)
  ) u_select (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .track(track),
      .ret  (ret),
      .stat (stat)
  );

endmodule
