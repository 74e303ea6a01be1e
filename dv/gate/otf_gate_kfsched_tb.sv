// Scheduler netlist reset check

`timescale 1ns / 1ps

module otf_gate_kfsched_tb;

  `include "otf_gate_harness.svh"

  // Power-on seed covariance of both banks (five parameters each)
  localparam logic [269:0] SeedCovDefault = {10{27'h1000000}};

  // Keep every upstream handshake idle and every downstream one ready. Note
  // that cand_ready follows the header bit of the offered beat even while
  // cand_valid is low, so cand_beat is held at 0 and cand_ready is checked
  // like any other ready.
  otf_syn_kfsched u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_seed_cov(SeedCovDefault),
      .cand_valid  (1'b0),
      .cand_ready  (),
      .cand_beat   ('0),
      .kf_req_valid(),
      .kf_req      (),
      .kf_res_valid('0),
      .kf_res      ('0),
      .track_valid (),
      .track_ready (1'b1),
      .track_trk   (),
      .refit_valid (1'b0),
      .refit_cmd   ('0),
      .idle        ()
  );

  // Skip kf_req and track_trk, flags included. Each lane registers kf_req
  // without reset and the worker reads it only with kf_req_valid, and
  // track_trk is read from the output FIFO, whose words are not reset and
  // which is only taken with track_valid.
  task automatic check_controls();
    check_known("cand_ready", u_dut.cand_ready);
    check_known("kf_req_valid", u_dut.kf_req_valid);
    check_known("track_valid", u_dut.track_valid);
    check_known("idle", u_dut.idle);
  endtask

endmodule
