// Hough array to scan bin interface

interface otf_bin_if #(
    parameter int unsigned NumCols = otf_pkg::NumCols
);
  import otf_pkg::*;

  logic fill_done;
  logic fill_buf;
  logic fill_bin_full;

  logic rd_en;
  logic rd_buf;
  logic [RowW-1:0] rd_row;
  logic [NumCols-1:0][NumLayers-1:0][BinWordW-1:0] rd_data;

  logic clr_en;
  logic clr_buf;
  logic [RowW-1:0] clr_row;

  modport hough(output fill_done, fill_buf, fill_bin_full, rd_data, input rd_en, rd_buf, rd_row, clr_en, clr_buf, clr_row);
  modport scan(input fill_done, fill_buf, fill_bin_full, rd_data, output rd_en, rd_buf, rd_row, clr_en, clr_buf, clr_row);
endinterface
