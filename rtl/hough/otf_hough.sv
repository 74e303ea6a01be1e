// Hough array

module otf_hough
  import otf_pkg::*;
  import otf_hough_pkg::*;
#(
    parameter int unsigned NUM_COLS = 32
) (
    input  logic                 clk,
    input  logic                 rst_n,
           otf_geom_if.hough     geo,
           otf_fill_ctl_if.hough fill,
           otf_bin_if.hough      bin,
    output otf_pkg::stat_t       stat,
    output logic                 idle
);

  // Reset clear of both buffers
  logic init_q;
  logic [InitCountW-1:0] init_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q <= 1'b1;
      init_count_q <= '0;
    end else if (init_q) begin
      init_count_q <= init_count_q + 1'b1;
      if (init_count_q == InitCountW'(InitClearCycles - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  // Merge the reset clear with the scan clears
  wipe_t   wipe;
  bin_rd_t rd;

  always_comb begin
    if (init_q) begin
      wipe.en   = (init_count_q < InitCountW'(NumRows));
      wipe.all  = 1'b1;
      wipe.hbuf = 1'b0;
      wipe.row  = init_count_q[RowW-1:0];
    end else begin
      wipe.en   = bin.clr_en;
      wipe.all  = 1'b0;
      wipe.hbuf = bin.clr_buf;
      wipe.row  = bin.clr_row;
    end
    rd.en   = bin.rd_en && !init_q;
    rd.hbuf = bin.rd_buf;
    rd.row  = bin.rd_row;
  end

  // Layer lanes
  logic [NumLayers-1:0] lane_hold;
  logic [NumLayers-1:0][NumBufs-1:0] lane_token;
  logic [NumLayers-1:0][NumBufs-1:0] lane_busy;
  logic [NumLayers-1:0][NumBufs-1:0] lane_bin_full;
  logic [NumLayers-1:0] lane_idle;

  for (genvar l = 0; l < NumLayers; l++) begin : g_lane
    lane_entry_t in_entry;
    logic [NUM_COLS-1:0][BinWordW-1:0] lane_rd_data;

    assign in_entry.eoe  = geo.eoe;
    assign in_entry.hbuf = geo.hbuf;
    assign in_entry.ht   = geo.ht[l];

    otf_hough_lane #(
        .NUM_COLS(NUM_COLS)
    ) u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (geo.valid[l] || geo.eoe),
        .in_entry (in_entry),
        .wipe     (wipe),
        .rd       (rd),
        .rd_data  (lane_rd_data),
        .hold     (lane_hold[l]),
        .token    (lane_token[l]),
        .busy     (lane_busy[l]),
        .bin_full (lane_bin_full[l]),
        .lane_idle(lane_idle[l])
    );

    for (genvar c = 0; c < NUM_COLS; c++) begin : g_col
      assign bin.rd_data[c][l] = lane_rd_data[c];
    end
  end

  // Flow control toward ingress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill.hold  <= 1'b1;
      fill.ready <= 1'b0;
    end else begin
      fill.hold  <= |lane_hold;
      fill.ready <= !init_q;
    end
  end

  // Fill completion in event order
  logic [NumBufs-1:0][NumLayers-1:0] token_seen_q;
  logic [NumBufs-1:0] full_seen_q;
  logic next_buf_q;
  logic [NumBufs-1:0] any_busy;
  logic [NumBufs-1:0] any_full;
  logic done;

  always_comb begin
    any_busy = '0;
    any_full = '0;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      any_busy = any_busy | lane_busy[l];
      any_full = any_full | lane_bin_full[l];
    end
  end

  // Token and busy flags both trail the cells by two cycles, so they describe the same moment
  assign done = (&token_seen_q[next_buf_q]) && !any_busy[next_buf_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_seen_q <= '0;
      full_seen_q <= '0;
      next_buf_q <= 1'b0;
      bin.fill_done <= 1'b0;
      bin.fill_buf <= 1'b0;
      bin.fill_bin_full <= 1'b0;
    end else begin
      for (int unsigned b = 0; b < NumBufs; b++) begin
        token_seen_q[b] <= token_seen_q[b] | lane_token_buf(1'(b));
        full_seen_q[b]  <= full_seen_q[b] | any_full[b];
      end
      bin.fill_done <= done;
      bin.fill_buf <= next_buf_q;
      bin.fill_bin_full <= full_seen_q[next_buf_q] || any_full[next_buf_q];
      if (done) begin
        token_seen_q[next_buf_q] <= '0;
        full_seen_q[next_buf_q] <= 1'b0;
        next_buf_q <= !next_buf_q;
      end
    end
  end

  function automatic logic [NumLayers-1:0] lane_token_buf(logic b);
    logic [NumLayers-1:0] tokens;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      tokens[l] = lane_token[l][b];
    end
    return tokens;
  endfunction

  // Counter pulse and idle
  always_comb begin
    stat = '0;
    stat.bin_full = bin.fill_done && bin.fill_bin_full;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= !init_q && (&lane_idle) && (token_seen_q == '0);
    end
  end

endmodule
