// Vertex finder netlist reset check

`timescale 1ns / 1ps

module otf_gate_pvfind_tb;

  `include "otf_gate_harness.svh"

  // Keep the input idle and the output ready, with both banks at their power-on values
  otf_syn_pvfind u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_pv_bin_shift({2{4'd6}}),
      .cfg_pv_window   ({2{3'd3}}),
      .cfg_pv_min_sum  ({2{12'h020}}),
      .cfg_pv_weight   ({2{128'h0809090A_0B0C0D0F_1114171C_20202010}}),
      .in_valid        (1'b0),
      .in_ready        (),
      .in_word         ('0),
      .in_bank         (1'b0),
      .out_tdata       (),
      .out_tvalid      (),
      .out_tlast       (),
      .out_tready      (1'b1),
      .stat            (),
      .idle            ()
  );

  // Skip out_tdata and out_tlast, which are loaded with each word and only read with out_tvalid
  task automatic check_controls();
    check_known("in_ready", u_dut.in_ready);
    check_known("out_tvalid", u_dut.out_tvalid);
    check_known("stat", u_dut.stat);
    check_known("idle", u_dut.idle);
  endtask

endmodule
