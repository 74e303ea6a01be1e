// Refit netlist reset check

`timescale 1ns / 1ps

module otf_gate_refit_tb;

  `include "otf_gate_harness.svh"

  // Command layout, lane[12:10], entry[9:4], refit[3], drop_layer[2:0]
  localparam int RefitCmdBits = 13;

  // Keep the track input idle and the track output ready. Both banks take their
  // power-on radius, cuts and hit variances, because the accepted ranges of the
  // radius and the variances exclude zero. The scattering tables are left at
  // zero, which is a legal entry.
  otf_syn_refit u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_ref_radius   ({2{RefRadiusDefault}}),
      .cfg_chi2_cut_rphi({2{Chi2CutRphiDefault}}),
      .cfg_chi2_cut_rz  ({2{Chi2CutRzDefault}}),
      .cfg_hit_var_rphi ({2{HitVarRphiDefault}}),
      .cfg_hit_var_z    ({2{HitVarZDefault}}),
      .cfg_ms_rphi      ('0),
      .cfg_ms_z         ('0),
      .track_in_valid   (1'b0),
      .track_in_ready   (),
      .track_in_trk     ('0),
      .track_out_valid  (),
      .track_out_ready  (1'b1),
      .track_out_trk    (),
      .refit_valid      (),
      .refit_cmd        (),
      .stat             (),
      .idle             ()
  );

  // Stop on a netlist with another command layout
  initial expect_bits("refit_cmd", $bits(u_dut.refit_cmd), RefitCmdBits);

  // Leave out track_out_trk and the lane and entry fields of refit_cmd. The
  // track word is read from the queue RAM, which is not reset, and select takes
  // it only with track_out_valid. The command register has no reset and loads
  // lane and entry from the release FIFO, which is not reset either, and the
  // scheduler takes them only with refit_valid.
  task automatic check_controls();
    check_known("track_in_ready", u_dut.track_in_ready);
    check_known("track_out_valid", u_dut.track_out_valid);
    check_known("refit_valid", u_dut.refit_valid);
    check_known("refit_cmd.refit", u_dut.refit_cmd[3]);
    check_known("refit_cmd.drop_layer", u_dut.refit_cmd[2:0]);
    check_known("stat", u_dut.stat);
    check_known("idle", u_dut.idle);
  endtask

endmodule
