// Geom netlist reset check

`timescale 1ns / 1ps

module otf_gate_geom_tb;

  `include "otf_gate_harness.svh"

  // Power-on block owners, every block unowned (NoLayer)
  localparam logic [47:0] BlockLayerDefault = {16{3'd7}};

  // Keep the lanes and the table port idle and load both banks with their power-on values
  otf_syn_geom u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_blk_layer     (BlockLayerDefault),
      .cfg_sector_phi    ({2{20'h00000}}),
      .cfg_ref_radius    ({2{RefRadiusDefault}}),
      .cfg_phi_row_scale ({2{16'h4800}}),
      .cfg_col_step_scale({2{16'h474B}}),
      .cfg_bend_tol      ({2{3'd2}}),
      .geotab_req        (1'b0),
      .geotab_we         (1'b0),
      .geotab_addr       ('0),
      .geotab_wdata      ('0),
      .geotab_rvalid     (),
      .geotab_rdata      (),
      .lane_valid        ('0),
      .lane_hit          ('0),
      .lane_hbuf         (1'b0),
      .lane_bank         (1'b0),
      .lane_eoe          (1'b0),
      .geo_valid         (),
      .geo_idx           (),
      .geo_pos           (),
      .geo_ht            (),
      .geo_hbuf          (),
      .geo_eoe           (),
      .idle              ()
  );

  // Leave out the words that travel with a valid. geotab_rdata is a register
  // without reset, read only with geotab_rvalid. geo_idx, geo_pos and geo_ht
  // (win_valid included) leave delay lines without reset and are read only
  // with geo_valid, and geo_hbuf leaves such a line and is read only with
  // geo_valid or geo_eoe.
  task automatic check_controls();
    check_known("geotab_rvalid", u_dut.geotab_rvalid);
    check_known("geo_valid", u_dut.geo_valid);
    check_known("geo_eoe", u_dut.geo_eoe);
    check_known("idle", u_dut.idle);
  endtask

endmodule
