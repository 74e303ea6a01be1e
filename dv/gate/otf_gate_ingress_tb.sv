// Ingress netlist reset check

`timescale 1ns / 1ps

module otf_gate_ingress_tb;

  `include "otf_gate_harness.svh"

  initial expect_bits("stat", $bits(u_dut.stat), $bits(otf_pkg::stat_t));

  // Keep the links quiet and the data path disabled, as after power-on
  otf_syn_ingress u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_tdata        ('0),
      .link_valid        ('0),
      .link_tlast        ('0),
      .cfg_enable        (1'b0),
      .cfg_active_bank   (1'b0),
      .cfg_blk_layer     ('0),
      .cfg_link_enable   ('1),
      .cfg_marker_timeout('0),
      .lane_valid        (),
      .lane_hit          (),
      .lane_hbuf         (),
      .lane_bank         (),
      .lane_eoe          (),
      .ev_valid          (),
      .ev_ready          (1'b1),
      .ev_rec            (),
      .fill_hold         (1'b0),
      .fill_ready        (1'b1),
      .fill_release_valid(1'b0),
      .fill_release_buf  (1'b0),
      .stat              (),
      .idle              ()
  );

  // The lane buffer and bank qualify lane_valid and are not checked
  task automatic check_controls();
    check_known("lane_valid", u_dut.lane_valid);
    check_known("lane_eoe", u_dut.lane_eoe);
    check_known("ev_valid", u_dut.ev_valid);
    check_known("stat", u_dut.stat & ~stat_qualifiers());
    check_known("idle", u_dut.idle);
  endtask

endmodule
