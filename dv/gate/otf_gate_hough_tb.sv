// Hough netlist reset check

`timescale 1ns / 1ps

module otf_gate_hough_tb;

  // Check past the bin clear after reset, which holds fill_ready and idle low for 66 cycles
  `define OTF_GATE_CHECK_CYCLES 160
  `include "otf_gate_harness.svh"

  // Bin readout of the 8-column layout size (8 columns, 6 layers, 47-bit words)
  localparam int BinReadBits = 8 * 6 * 47;

  // Send no hits and leave the bins unread and uncleared
  otf_syn_hough u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .geo_valid        ('0),
      .geo_ht           ('0),
      .geo_hbuf         (1'b0),
      .geo_eoe          (1'b0),
      .fill_hold        (),
      .fill_ready       (),
      .bin_fill_done    (),
      .bin_fill_buf     (),
      .bin_fill_bin_full(),
      .bin_rd_en        (1'b0),
      .bin_rd_buf       (1'b0),
      .bin_rd_row       ('0),
      .bin_rd_data      (),
      .bin_clr_en       (1'b0),
      .bin_clr_buf      (1'b0),
      .bin_clr_row      ('0),
      .stat             (),
      .idle             ()
  );

  // Stop on a netlist of another column count
  initial expect_bits("bin_rd_data", $bits(u_dut.bin_rd_data), BinReadBits);

  // Leave out bin_rd_data. Each cell selects it from its bin memories with
  // rd_hbuf_q, a register without reset that only loads with bin_rd_en, and the
  // scan takes the word only in the cycle after its own bin_rd_en.
  task automatic check_controls();
    check_known("fill_hold", u_dut.fill_hold);
    check_known("fill_ready", u_dut.fill_ready);
    check_known("bin_fill_done", u_dut.bin_fill_done);
    check_known("bin_fill_buf", u_dut.bin_fill_buf);
    check_known("bin_fill_bin_full", u_dut.bin_fill_bin_full);
    check_known("stat", u_dut.stat);
    check_known("idle", u_dut.idle);
  endtask

endmodule
