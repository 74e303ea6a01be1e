// Sideband transmit side of one neighbour

module otf_sideband_tx
  import otf_pkg::*;
#(
    parameter int unsigned SIDE = SbSideLo
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        take,
    input  logic         [    OutW-1:0] word,
    input  sb_track_t                   beat,
    input  logic                        enable,
           otf_sb_if.src                tx,
    output logic                        send,
    output logic         [SbCountW-1:0] count
);

  // Only the type, flags and phi0 of a word decide where it goes
  /* verilator lint_off UNUSEDSIGNAL */
  track_word_t track;
  trailer_word_t trailer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic is_trailer;
  logic own_half;
  logic marker_send;
  logic [SbCountW-1:0] count_q;
  sb_marker_t marker;

  logic valid_q;
  logic last_q;
  logic [SbW-1:0] data_q;

  assign track = track_word_t'(word);
  assign trailer = trailer_word_t'(word);
  assign is_trailer = word[OutW-1];

  // Pick the tracks of this side's half of the overlap band
  if (SIDE == SbSideLo) begin : g_lo
    assign own_half = track.phi0 < 0;
  end else begin : g_hi
    assign own_half = track.phi0 >= 0;
  end

  assign send = take && !is_trailer && track.flag_overlap && own_half && enable &&
      (count_q < SbCountW'(SbCap));
  assign marker_send = take && is_trailer && enable;

  // Count the tracks sent for the open event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      if (take && is_trailer) count_q <= '0;
      else if (send) count_q <= count_q + 1'b1;
    end
  end

  assign count = count_q;

  always_comb begin
    marker = '0;
    marker.dropped = trailer.flags[FlagDropped];
    marker.count = count_q;
    marker.tag = trailer.tag;
  end

  // Drive the link from registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= send || marker_send;
    end
  end

  always_ff @(posedge clk) begin
    if (send || marker_send) begin
      last_q <= marker_send;
      data_q <= marker_send ? SbW'(marker) : SbW'(beat);
    end
  end

  assign tx.valid = valid_q;
  assign tx.last  = last_q;
  assign tx.data  = data_q;

endmodule
