// Kalman worker netlist reset check

`timescale 1ns / 1ps

module otf_gate_kfupd_tb;

  `include "otf_gate_harness.svh"

  // Send no request. Both banks take their power-on radius and hit variances,
  // because the accepted ranges of both exclude zero. The scattering tables are
  // left at zero, which is a legal entry.
  otf_syn_kfupd u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_ref_radius  ({2{RefRadiusDefault}}),
      .cfg_hit_var_rphi({2{HitVarRphiDefault}}),
      .cfg_hit_var_z   ({2{HitVarZDefault}}),
      .cfg_ms_rphi     ('0),
      .cfg_ms_z        ('0),
      .kf_req_valid    (1'b0),
      .kf_req          ('0),
      .kf_res_valid    (),
      .kf_res          ()
  );

  // Leave out kf_res with its sat flag. The tag and the state leave delay
  // lines and hold RAMs without reset, and each scheduler lane takes the word
  // only with kf_res_valid. The default 32 cycles are enough, because
  // kf_res_valid is the last bit of valid_q, which the synchronous reset clears
  // in all 42 stages.
  task automatic check_controls();
    check_known("kf_res_valid", u_dut.kf_res_valid);
  endtask

endmodule
