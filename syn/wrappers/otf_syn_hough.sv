// Hough array synthesis wrapper

module otf_syn_hough
  import otf_pkg::*;
#(
    parameter int unsigned NUM_COLS = NumCols
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic    [NumLayers-1:0]                              geo_valid,
    input  ht_hit_t [NumLayers-1:0]                              geo_ht,
    input  logic                                                 geo_hbuf,
    input  logic                                                 geo_eoe,
    output logic                                                 fill_hold,
    output logic                                                 fill_ready,
    output logic                                                 bin_fill_done,
    output logic                                                 bin_fill_buf,
    output logic                                                 bin_fill_bin_full,
    input  logic                                                 bin_rd_en,
    input  logic                                                 bin_rd_buf,
    input  logic    [     RowW-1:0]                              bin_rd_row,
    output logic    [ NUM_COLS-1:0][NumLayers-1:0][BinWordW-1:0] bin_rd_data,
    input  logic                                                 bin_clr_en,
    input  logic                                                 bin_clr_buf,
    input  logic    [     RowW-1:0]                              bin_clr_row,
    output stat_t                                                stat,
    output logic                                                 idle
);

  otf_geom_if geo_if ();
  otf_fill_ctl_if fill_if ();
  otf_bin_if #(.NumCols(NUM_COLS)) bin_if ();

  // Converted hits in
  assign geo_if.valid = geo_valid;
  assign geo_if.idx = '0;
  assign geo_if.pos = '0;
  assign geo_if.ht = geo_ht;
  assign geo_if.hbuf = geo_hbuf;
  assign geo_if.eoe = geo_eoe;

  // Fill control out
  assign fill_hold = fill_if.hold;
  assign fill_ready = fill_if.ready;
  assign fill_if.release_valid = 1'b0;
  assign fill_if.release_buf = 1'b0;

  // Bin readout and clear
  assign bin_fill_done = bin_if.fill_done;
  assign bin_fill_buf = bin_if.fill_buf;
  assign bin_fill_bin_full = bin_if.fill_bin_full;
  assign bin_rd_data = bin_if.rd_data;
  assign bin_if.rd_en = bin_rd_en;
  assign bin_if.rd_buf = bin_rd_buf;
  assign bin_if.rd_row = bin_rd_row;
  assign bin_if.clr_en = bin_clr_en;
  assign bin_if.clr_buf = bin_clr_buf;
  assign bin_if.clr_row = bin_clr_row;

  otf_hough #(
      .NUM_COLS(NUM_COLS)
  ) u_hough (
      .clk  (clk),
      .rst_n(rst_n),
      .geo  (geo_if),
      .fill (fill_if),
      .bin  (bin_if),
      .stat (stat),
      .idle (idle)
  );

endmodule
