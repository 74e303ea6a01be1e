// Select netlist reset check

`timescale 1ns / 1ps

module otf_gate_select_tb;

  `include "otf_gate_harness.svh"

  // Keep both handshakes idle and load both banks with their power-on values
  otf_syn_select u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_ref_radius   ({2{RefRadiusDefault}}),
      .cfg_chi2_cut_rphi({2{Chi2CutRphiDefault}}),
      .cfg_chi2_cut_rz  ({2{Chi2CutRzDefault}}),
      .cfg_qopt_cut     ({2{16'h5555}}),
      .cfg_overlap_band ({2{20'h00B61}}),
      .track_valid      (1'b0),
      .track_ready      (),
      .track_trk        ('0),
      .ret_valid        (),
      .ret_ready        (1'b1),
      .ret_ret          (),
      .stat             ()
  );

  // Skip ret_ret, accept flag included. It is read from the retirement FIFO,
  // which is not reset, and egress only takes it with ret_valid.
  task automatic check_controls();
    check_known("track_ready", u_dut.track_ready);
    check_known("ret_valid", u_dut.ret_valid);
    check_known("stat", u_dut.stat);
  endtask

endmodule
