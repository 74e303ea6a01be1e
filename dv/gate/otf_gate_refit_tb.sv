// Refit netlist reset check

`timescale 1ns / 1ps

module otf_gate_refit_tb;

  `include "otf_gate_harness.svh"

  // Power-on hit variances of one bank, layer 5 first
  localparam logic [95:0] HitVarRphiDefault = {
    16'd43, 16'd65, 16'd108, 16'd139, 16'd284, 16'd557
  };
  localparam logic [95:0] HitVarZDefault = {
    16'd1475, 16'd1475, 16'd1475, 16'd164, 16'd164, 16'd164
  };

  // Command layout, lane[12:10], entry[9:4], refit[3], drop_layer[2:0]
  localparam int RefitCmdBits = 13;

  // Keep the track input idle and the track output ready. Both banks take their
  // power-on radius, cuts and hit variances, because the accepted ranges of the
  // radius and the variances exclude zero. The scattering tables are left at
  // zero, which is a legal entry.
  otf_syn_refit u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_ref_radius   ({2{16'h5140}}),
      .cfg_chi2_cut_rphi({2{14'h0547}}),
      .cfg_chi2_cut_rz  ({2{14'h05E1}}),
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
  initial begin
    if ($bits(u_dut.refit_cmd) != RefitCmdBits) begin
      $display("gate: FAIL refit_cmd has %0d bits, expected %0d",
               $bits(u_dut.refit_cmd), RefitCmdBits);
      $finish;
    end
  end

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
