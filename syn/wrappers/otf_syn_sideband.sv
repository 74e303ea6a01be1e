// Sideband unit synthesis wrapper

module otf_syn_sideband
  import otf_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic  [        1:0][   SbSides-1:0] cfg_sb_enable,
    input  logic  [        1:0][SbTimeoutW-1:0] cfg_sb_timeout,
    input  logic  [        1:0][   SbQoptW-1:0] cfg_sb_tol_qopt,
    input  logic  [        1:0][    SbPhiW-1:0] cfg_sb_tol_phi0,
    input  logic  [        1:0][    SbCotW-1:0] cfg_sb_tol_cot,
    input  logic  [        1:0][      SbZW-1:0] cfg_sb_tol_z0,
    input  logic                                in_valid,
    output logic                                in_ready,
    input  logic  [   OutW-1:0]                 in_word,
    input  logic                                in_bank,
    output logic                                out_valid,
    input  logic                                out_ready,
    output logic  [   OutW-1:0]                 out_word,
    output logic                                out_bank,
    output logic  [SbSides-1:0][       SbW-1:0] tx_data,
    output logic  [SbSides-1:0]                 tx_valid,
    output logic  [SbSides-1:0]                 tx_last,
    input  logic  [SbSides-1:0][       SbW-1:0] rx_data,
    input  logic  [SbSides-1:0]                 rx_valid,
    input  logic  [SbSides-1:0]                 rx_last,
    output stat_t                               stat,
    output logic                                idle
);

  otf_cfg_if cfg_if ();
  otf_word_if in_if ();
  otf_word_if out_if ();
  otf_sb_if tx_if[SbSides] ();
  otf_sb_if rx_if[SbSides] ();

  // Configuration fields read by the unit, the rest tied off
  assign cfg_if.enable = 1'b0;
  assign cfg_if.active_bank = 1'b0;
  assign cfg_if.blk_layer = '0;
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      cfg_if.bank[b] = '0;
      cfg_if.bank[b].sb_enable = cfg_sb_enable[b];
      cfg_if.bank[b].sb_timeout = cfg_sb_timeout[b];
      cfg_if.bank[b].sb_tol_qopt = cfg_sb_tol_qopt[b];
      cfg_if.bank[b].sb_tol_phi0 = cfg_sb_tol_phi0[b];
      cfg_if.bank[b].sb_tol_cot = cfg_sb_tol_cot[b];
      cfg_if.bank[b].sb_tol_z0 = cfg_sb_tol_z0[b];
    end
  end

  // Words from egress and to the vertex finder
  assign in_if.valid = in_valid;
  assign in_if.word = in_word;
  assign in_if.bank = in_bank;
  assign in_ready = in_if.ready;
  assign out_valid = out_if.valid;
  assign out_word = out_if.word;
  assign out_bank = out_if.bank;
  assign out_if.ready = out_ready;

  // Sideband links
  for (genvar side = 0; side < SbSides; side++) begin : g_side
    assign tx_data[side] = tx_if[side].data;
    assign tx_valid[side] = tx_if[side].valid;
    assign tx_last[side] = tx_if[side].last;
    assign rx_if[side].data = rx_data[side];
    assign rx_if[side].valid = rx_valid[side];
    assign rx_if[side].last = rx_last[side];
  end

  otf_sideband u_sideband (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_if),
      .in   (in_if),
      .out  (out_if),
      .tx   (tx_if),
      .rx   (rx_if),
      .stat (stat),
      .idle (idle)
  );

endmodule
