// Sideband receive FIFO and hold register

module otf_sideband_rx
  import otf_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
           otf_sb_if.dst                       rx,
    input  logic                               release_hold,
    output logic                               hold_full,
    output logic         [           TagW-1:0] hold_tag,
    output logic                               hold_bad,
    output logic                               hold_dropped,
    output logic         [$clog2(SbCap+1)-1:0] hold_count,
    output sb_track_t    [          SbCap-1:0] hold_tracks,
    output logic                               marker_pending,
    output logic                               lost,
    output logic                               bad_released
);

  localparam int unsigned AddrW = $clog2(SbRxDepth);
  localparam int unsigned HoldCountW = $clog2(SbCap + 1);
  localparam int unsigned BeatW = $bits(sb_track_t) - 2;

  // FIFO entry, with the reserved bits of the beat left out
  typedef struct packed {
    logic lost;
    logic last;
    logic [BeatW-1:0] beat;
  } rx_entry_t;

  logic [AddrW:0] wr_ptr_q;
  logic [AddrW:0] rd_ptr_q;
  logic [AddrW:0] used;
  logic [AddrW:0] waiting;
  logic fifo_full;
  logic fifo_empty;
  logic write;
  logic lost_q;
  rx_entry_t wr_entry;
  logic [AddrW:0] markers_q;

  logic read;
  logic rvalid_q;
  rx_entry_t rd_entry;
  logic consume;
  // Only the tag, count and drop flag of a marker are read
  /* verilator lint_off UNUSEDSIGNAL */
  sb_marker_t marker;
  /* verilator lint_on UNUSEDSIGNAL */

  logic full_q;
  logic over_q;
  logic lost_seen_q;
  logic [HoldCountW-1:0] count_q;
  logic [TagW-1:0] tag_q;
  logic bad_q;
  logic dropped_q;
  sb_track_t [SbCap-1:0] tracks_q;

  // Write every beat that finds room
  // A beat read ahead into the RAM output still counts until it is loaded, so that the FIFO holds
  // exactly SbRxDepth beats while the hold register is full.
  assign used = wr_ptr_q - rd_ptr_q;
  assign waiting = used + (AddrW + 1)'(rvalid_q);
  assign fifo_full = waiting == (AddrW + 1)'(SbRxDepth);
  assign fifo_empty = used == '0;
  assign write = rx.valid && !fifo_full;
  assign lost = rx.valid && fifo_full;

  // Mark the next beat written after a loss
  always_comb begin
    wr_entry = '0;
    wr_entry.last = rx.last;
    wr_entry.lost = lost_q;
    wr_entry.beat = rx.data[BeatW-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      lost_q   <= 1'b0;
    end else begin
      if (write) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (lost) lost_q <= 1'b1;
      else if (write) lost_q <= 1'b0;
    end
  end

  // Count the markers in the FIFO and the one being written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      markers_q <= '0;
    end else begin
      markers_q <= markers_q + (AddrW + 1)'(write && rx.last) - (AddrW + 1)'(consume && rd_entry.last);
    end
  end

  assign marker_pending = (markers_q != '0) || (write && rx.last);

  otf_ram_1r1w #(
      .Depth(SbRxDepth),
      .Width($bits(rx_entry_t))
  ) u_fifo (
      .clk  (clk),
      .we   (write),
      .waddr(wr_ptr_q[AddrW-1:0]),
      .wdata(wr_entry),
      .re   (read),
      .raddr(rd_ptr_q[AddrW-1:0]),
      .rdata(rd_entry)
  );

  // Read ahead into the RAM output while the hold register takes beats
  assign consume = rvalid_q && !full_q;
  assign read = !fifo_empty && (!rvalid_q || consume);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      rvalid_q <= 1'b0;
    end else begin
      if (read) rd_ptr_q <= rd_ptr_q + 1'b1;
      if (read) rvalid_q <= 1'b1;
      else if (consume) rvalid_q <= 1'b0;
    end
  end

  // Load one neighbour event into the hold register
  assign marker = sb_marker_t'({{(SbW - BeatW) {1'b0}}, rd_entry.beat});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q <= 1'b0;
      over_q <= 1'b0;
      lost_seen_q <= 1'b0;
      count_q <= '0;
    end else begin
      if (release_hold && full_q) begin
        full_q <= 1'b0;
        over_q <= 1'b0;
        lost_seen_q <= 1'b0;
        count_q <= '0;
      end else if (consume) begin
        if (rd_entry.last) full_q <= 1'b1;
        else if (count_q == HoldCountW'(SbCap)) over_q <= 1'b1;
        else count_q <= count_q + 1'b1;
        if (!rd_entry.last && rd_entry.lost) lost_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (consume && rd_entry.last) begin
      tag_q <= marker.tag;
      dropped_q <= marker.dropped;
      bad_q <= over_q || lost_seen_q || rd_entry.lost || (marker.count != SbCountW'(count_q));
    end
  end

  for (genvar entry = 0; entry < SbCap; entry++) begin : g_track
    always_ff @(posedge clk) begin
      if (consume && !rd_entry.last && (count_q == HoldCountW'(entry))) begin
        tracks_q[entry] <= sb_track_t'({2'b00, rd_entry.beat});
      end
    end
  end

  // Status
  assign hold_full = full_q;
  assign hold_tag = tag_q;
  assign hold_bad = bad_q;
  assign hold_dropped = dropped_q;
  assign hold_count = count_q;
  assign hold_tracks = tracks_q;
  assign bad_released = release_hold && full_q && bad_q;

endmodule
