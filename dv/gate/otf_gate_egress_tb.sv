// Egress netlist reset check

`timescale 1ns / 1ps

module otf_gate_egress_tb;

  `include "otf_gate_harness.svh"

  initial expect_bits("stat", $bits(u_dut.stat), $bits(otf_pkg::stat_t));

  // Keep every upstream handshake idle
  otf_syn_egress u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_start_valid(1'b0),
      .slot_start_ready(),
      .slot_start_rec  ('0),
      .slot_start_drop (),
      .slot_start_slot (),
      .slot_done_valid (1'b0),
      .slot_done_ready (),
      .slot_done_slot  ('0),
      .slot_done_count ('0),
      .slot_done_flags ('0),
      .ret_valid       (1'b0),
      .ret_ready       (),
      .ret_ret         ('0),
      .out_valid       (),
      .out_word        (),
      .out_bank        (),
      .out_ready       (1'b1),
      .stat            (),
      .idle            ()
  );

  task automatic check_controls();
    check_known("slot_start_ready", u_dut.slot_start_ready);
    check_known("slot_start_drop", u_dut.slot_start_drop);
    check_known("slot_done_ready", u_dut.slot_done_ready);
    check_known("ret_ready", u_dut.ret_ready);
    check_known("out_valid", u_dut.out_valid);
    check_known("stat", u_dut.stat & ~stat_qualifiers());
    check_known("idle", u_dut.idle);
  endtask

endmodule
