// Hough layer lane

module otf_hough_lane
  import otf_pkg::*;
  import otf_hough_pkg::*;
#(
    parameter int unsigned NUM_COLS = 32
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     in_valid,
    input  lane_entry_t                              in_entry,
    input  wipe_t                                    wipe,
    input  bin_rd_t                                  rd,
    output logic        [NUM_COLS-1:0][BinWordW-1:0] rd_data,
    output logic                                     hold,
    output logic        [ NumBufs-1:0]               token,
    output logic        [ NumBufs-1:0]               busy,
    output logic        [ NumBufs-1:0]               bin_full,
    output logic                                     lane_idle
);

  // Input FIFO
  logic fifo_valid;
  lane_entry_t fifo_entry;
  logic fifo_pop;
  logic [LaneFifoCountW-1:0] fifo_count;
  logic fifo_empty;
  logic advance;

  otf_hough_fifo #(
      .Depth(LaneFifoDepth),
      .Width($bits(lane_entry_t))
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (in_valid),
      .wr_data  (in_entry),
      .out_valid(fifo_valid),
      .out_data (fifo_entry),
      .pop      (fifo_pop),
      .count    (fifo_count),
      .empty    (fifo_empty)
  );

  assign fifo_pop = advance && fifo_valid;
  assign hold = (fifo_count > LaneFifoCountW'(HoldLevel));

  // Register the readout and clear requests once per lane
  wipe_t   wipe_q;
  bin_rd_t rd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wipe_q.en <= 1'b0;
      rd_q.en   <= 1'b0;
    end else begin
      wipe_q.en <= wipe.en;
      rd_q.en   <= rd.en;
    end
  end

  always_ff @(posedge clk) begin
    wipe_q.all  <= wipe.all;
    wipe_q.hbuf <= wipe.hbuf;
    wipe_q.row  <= wipe.row;
    rd_q.hbuf   <= rd.hbuf;
    rd_q.row    <= rd.row;
  end

  // Column cells
  logic [NUM_COLS:0] chain_valid;
  lane_entry_t chain_entry[NUM_COLS+1];
  logic [NUM_COLS-1:0] cell_nearly_full;
  logic [NUM_COLS-1:0][NumBufs-1:0] cell_busy;
  logic [NUM_COLS-1:0][NumBufs-1:0] cell_bin_full;
  logic [NUM_COLS-1:0] cell_idle;

  assign chain_valid[0] = fifo_valid;
  assign chain_entry[0] = fifo_entry;

  for (genvar c = 0; c < NUM_COLS; c++) begin : g_col
    otf_hough_cell #(
        .Col(c)
    ) u_cell (
        .clk        (clk),
        .rst_n      (rst_n),
        .advance    (advance),
        .in_valid   (chain_valid[c]),
        .in_entry   (chain_entry[c]),
        .out_valid  (chain_valid[c+1]),
        .out_entry  (chain_entry[c+1]),
        .wipe       (wipe_q),
        .rd         (rd_q),
        .rd_data    (rd_data[c]),
        .nearly_full(cell_nearly_full[c]),
        .busy       (cell_busy[c]),
        .bin_full   (cell_bin_full[c]),
        .cell_idle  (cell_idle[c])
    );
  end

  // Pause the whole lane while any write queue is nearly full
  logic stall_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= |cell_nearly_full;
    end
  end

  assign advance = !stall_q;

  // Token leaving the last column, pending writes and full bins per buffer
  logic [NumBufs-1:0] token_d;
  logic [NumBufs-1:0] busy_d;
  logic [NumBufs-1:0] bin_full_d;

  always_comb begin
    token_d = '0;
    if (advance && chain_valid[NUM_COLS] && chain_entry[NUM_COLS].eoe) begin
      token_d[chain_entry[NUM_COLS].hbuf] = 1'b1;
    end
    busy_d = '0;
    bin_full_d = '0;
    for (int unsigned c = 0; c < NUM_COLS; c++) begin
      busy_d = busy_d | cell_busy[c];
      bin_full_d = bin_full_d | cell_bin_full[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token <= '0;
      busy <= '0;
      bin_full <= '0;
      lane_idle <= 1'b1;
    end else begin
      token <= token_d;
      busy <= busy_d;
      bin_full <= bin_full_d;
      lane_idle <= fifo_empty && (&cell_idle);
    end
  end

endmodule
