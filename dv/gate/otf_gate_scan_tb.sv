// Scan netlist reset check

`timescale 1ns / 1ps

module otf_gate_scan_tb;

  `include "otf_gate_harness.svh"

  // Bin readout of the 8-column layout size (8 columns, 6 layers, 47-bit words)
  localparam int BinReadBits = 8 * 6 * 47;

  // Power-on majority of both banks
  localparam logic [5:0] MajorityDefault = {3'd5, 3'd5};

  // Keep every upstream handshake idle and every downstream one ready
  otf_syn_scan u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_majority      (MajorityDefault),
      .ev_valid          (1'b0),
      .ev_ready          (),
      .ev_rec            ('0),
      .bin_fill_done     (1'b0),
      .bin_fill_buf      (1'b0),
      .bin_fill_bin_full (1'b0),
      .bin_rd_en         (),
      .bin_rd_buf        (),
      .bin_rd_row        (),
      .bin_rd_data       ('0),
      .bin_clr_en        (),
      .bin_clr_buf       (),
      .bin_clr_row       (),
      .hs_en             (),
      .hs_hbuf           (),
      .hs_addr           (),
      .hs_data           ('0),
      .fill_release_valid(),
      .fill_release_buf  (),
      .slot_start_valid  (),
      .slot_start_ready  (1'b1),
      .slot_start_rec    (),
      .slot_start_drop   (1'b0),
      .slot_start_slot   ('0),
      .slot_done_valid   (),
      .slot_done_ready   (1'b1),
      .slot_done_slot    (),
      .slot_done_count   (),
      .slot_done_flags   (),
      .cand_valid        (),
      .cand_ready        (1'b1),
      .cand_beat         (),
      .stat              (),
      .idle              ()
  );

  // Stop on a netlist of another column count
  initial expect_bits("bin_rd_data", $bits(u_dut.bin_rd_data), BinReadBits);

  // Leave out the fields that travel with an enable or a valid. The buffer
  // selects, rows and hitstore addresses sit in registers without reset, the
  // slot_done fields and cand_beat are read from queue entries that are not
  // reset, and slot_start_rec carries the bin-full flag of the held event. Each
  // is read only together with its own enable or valid.
  task automatic check_controls();
    check_known("ev_ready", u_dut.ev_ready);
    check_known("bin_rd_en", u_dut.bin_rd_en);
    check_known("bin_clr_en", u_dut.bin_clr_en);
    check_known("hs_en", u_dut.hs_en);
    check_known("fill_release_valid", u_dut.fill_release_valid);
    check_known("slot_start_valid", u_dut.slot_start_valid);
    check_known("slot_done_valid", u_dut.slot_done_valid);
    check_known("cand_valid", u_dut.cand_valid);
    check_known("stat", u_dut.stat);
    check_known("idle", u_dut.idle);
  endtask

endmodule
