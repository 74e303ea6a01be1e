// Sideband formal harness

module otf_sideband_formal
  import otf_pkg::*;
#(
    parameter int unsigned CAND_LIMIT = 3,
    parameter int unsigned TIMEOUT_MAX = 2,
    parameter bit QUIET = 1'b0,
    parameter bit OUT_READY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic            in_valid,
    input logic [OutW-1:0] in_word,
    input logic            in_bank,
    input logic            out_ready,

    input logic [SbSides-1:0]          rx_valid,
    input logic [SbSides-1:0]          rx_last,
    input logic [SbSides-1:0][SbW-1:0] rx_data,

    input logic [1:0][   SbSides-1:0] bank_enable,
    input logic [1:0][SbTimeoutW-1:0] bank_timeout,
    input logic [1:0][   SbQoptW-1:0] bank_tol_qopt,
    input logic [1:0][    SbPhiW-1:0] bank_tol_phi0,
    input logic [1:0][    SbCotW-1:0] bank_tol_cot,
    input logic [1:0][      SbZW-1:0] bank_tol_z0,

    input logic watch_word,
    input logic watch_trailer
);

  localparam int unsigned TrackW = $clog2(CAND_LIMIT + 1);
  localparam int unsigned TrackedCands = 2 ** $clog2(CAND_LIMIT);
  localparam int unsigned Ring = 8;
  localparam int unsigned RingW = $clog2(Ring);

  otf_cfg_if cfg_if ();
  otf_word_if in_if ();
  otf_word_if out_if ();
  otf_sb_if tx_if[SbSides] ();
  otf_sb_if rx_if[SbSides] ();
  stat_t stat;
  logic idle;

  logic [1:0][SbSides-1:0] bank_enable_q;
  logic [1:0][SbTimeoutW-1:0] bank_timeout_q;
  logic [1:0][SbQoptW-1:0] bank_tol_qopt_q;
  logic [1:0][SbPhiW-1:0] bank_tol_phi0_q;
  logic [1:0][SbCotW-1:0] bank_tol_cot_q;
  logic [1:0][SbZW-1:0] bank_tol_z0_q;

  logic [SbSides-1:0] tx_valid;
  logic [SbSides-1:0] tx_last;
  logic [SbSides-1:0][SbW-1:0] tx_data;

  track_word_t in_track;
  trailer_word_t in_trailer;
  logic take;
  logic started_q;
  logic open_q;
  logic open_bank_q;
  logic [CandIdW-1:0] last_cand_q;
  logic [TrackW-1:0] tracks_q;
  logic tag_seen_q;
  logic [TagW-1:0] next_tag_q;
  logic wait_q;
  logic [OutW-1:0] wait_word_q;
  logic wait_bank_q;

  // Constant banks with only the sideband settings
  always_comb begin
    cfg_if.enable = 1'b1;
    cfg_if.active_bank = 1'b0;
    cfg_if.blk_layer = '0;
    for (int b = 0; b < 2; b++) begin
      cfg_if.bank[b] = '0;
      cfg_if.bank[b].sb_enable = bank_enable[b];
      cfg_if.bank[b].sb_timeout = bank_timeout[b];
      cfg_if.bank[b].sb_tol_qopt = bank_tol_qopt[b];
      cfg_if.bank[b].sb_tol_phi0 = bank_tol_phi0[b];
      cfg_if.bank[b].sb_tol_cot = bank_tol_cot[b];
      cfg_if.bank[b].sb_tol_z0 = bank_tol_z0[b];
    end
  end

  assign in_if.valid  = in_valid;
  assign in_if.word   = in_word;
  assign in_if.bank   = in_bank;
  assign out_if.ready = out_ready;

  for (genvar side = 0; side < SbSides; side++) begin : g_link
    assign rx_if[side].valid = rx_valid[side];
    assign rx_if[side].last = rx_last[side];
    assign rx_if[side].data = rx_data[side];
    assign tx_valid[side] = tx_if[side].valid;
    assign tx_last[side] = tx_if[side].last;
    assign tx_data[side] = tx_if[side].data;
  end

  otf_sideband u_dut (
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

  otf_sideband_props #(
      .RING         (Ring),
      .TRACKED_CANDS(TrackedCands)
  ) u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_if.ready),
      .in_word      (in_word),
      .in_bank      (in_bank),
      .out_valid    (out_if.valid),
      .out_ready    (out_ready),
      .out_word     (out_if.word),
      .out_bank     (out_if.bank),
      .bank_enable  (bank_enable),
      .bank_timeout (bank_timeout),
      .tx_valid     (tx_valid),
      .tx_last      (tx_last),
      .tx_data      (tx_data),
      .rx_valid     (rx_valid),
      .rx_last      (rx_last),
      .rx_data      (rx_data),
      .rx_lost      (stat.sb_rx_lost),
      .watch_word   (watch_word),
      .watch_trailer(watch_trailer)
  );

  // Reset in the first cycle only
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk) started_q || !rst_n);
  assume property (@(posedge clk) !started_q || rst_n);

  // Banks hold their settings, with timeouts from 1 to TIMEOUT_MAX
  always_ff @(posedge clk) begin
    bank_enable_q   <= bank_enable;
    bank_timeout_q  <= bank_timeout;
    bank_tol_qopt_q <= bank_tol_qopt;
    bank_tol_phi0_q <= bank_tol_phi0;
    bank_tol_cot_q  <= bank_tol_cot;
    bank_tol_z0_q   <= bank_tol_z0;
  end

  assume property (@(posedge clk) !started_q || ((bank_enable == bank_enable_q) &&
      (bank_timeout == bank_timeout_q) && (bank_tol_qopt == bank_tol_qopt_q) &&
      (bank_tol_phi0 == bank_tol_phi0_q) && (bank_tol_cot == bank_tol_cot_q) && (bank_tol_z0 == bank_tol_z0_q)));

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assume property (@(posedge clk) (bank_timeout[b] != '0) && (bank_timeout[b] <= SbTimeoutW'(TIMEOUT_MAX)));
  end

  // Follow the open event at the input
  assign take = in_valid && in_if.ready;
  assign in_track = track_word_t'(in_word);
  assign in_trailer = trailer_word_t'(in_word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      tracks_q <= '0;
      tag_seen_q <= 1'b0;
      wait_q <= 1'b0;
    end else begin
      if (take && in_word[OutW-1]) begin
        open_q <= 1'b0;
        tracks_q <= '0;
        tag_seen_q <= 1'b1;
      end else if (take) begin
        open_q   <= 1'b1;
        tracks_q <= tracks_q + 1'b1;
      end
      wait_q <= in_valid && !in_if.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      open_bank_q <= in_bank;
      last_cand_q <= in_track.cand;
    end
    if (take && in_word[OutW-1]) next_tag_q <= in_trailer.tag + 1'b1;
    wait_word_q <= in_word;
    wait_bank_q <= in_bank;
  end

  // Words hold until taken, and an event keeps its bank
  assume property (@(posedge clk) !wait_q || (in_valid && (in_word == wait_word_q) && (in_bank == wait_bank_q)));
  assume property (@(posedge clk) !(in_valid && open_q) || (in_bank == open_bank_q));

  // Tracks in candidate order below CAND_LIMIT
  assume property (@(posedge clk) !in_valid || in_word[OutW-1] ||
      ((in_track.cand < CandIdW'(CAND_LIMIT)) && (!open_q || (in_track.cand > last_cand_q))));

  // Trailers count the tracks, tags rise by one or two, sideband fields clear
  assume property (@(posedge clk) !in_valid || !in_word[OutW-1] ||
      ((in_trailer.track_count == CandCountW'(tracks_q)) && (in_trailer.bank == in_bank) &&
       (in_trailer.sb_removed == '0) && !in_trailer.flags[FlagSbLoMissing] &&
       !in_trailer.flags[FlagSbHiMissing] && (!in_trailer.flags[FlagDropped] || (tracks_q == '0))));
  assume property (@(posedge clk) !in_valid || !in_word[OutW-1] || !tag_seen_q ||
      (in_trailer.tag == next_tag_q) || (in_trailer.tag == next_tag_q + 1'b1));

  // A quiet run keeps the output ready and the receive links silent
  if (QUIET) begin : g_quiet
    assume property (@(posedge clk) out_ready && (rx_valid == '0));
  end

  // A run with the output always ready
  if (OUT_READY) begin : g_out_ready
    assume property (@(posedge clk) out_ready);
  end

  // Removals where the buffer is read, a few cycles before the trailer leaves
  // Number the events read from the buffer as the properties number them at the input.
  localparam int unsigned CandW = $clog2(TrackedCands);

  track_word_t read_track;
  logic read_remove;
  logic [7:0] read_ord_q;
  logic [RingW-1:0] read_slot;
  logic [CandW-1:0] read_cand;
  logic read_side;

  assign read_track  = track_word_t'(u_dut.u_core.u_out.entry.word);
  assign read_remove = u_dut.u_core.u_out.removed;
  assign read_slot   = RingW'(read_ord_q);
  assign read_cand   = CandW'(read_track.cand);
  assign read_side   = u_props.side_q[read_slot][read_cand];

  always_ff @(posedge clk) begin
    if (!rst_n) read_ord_q <= '0;
    else if (u_dut.u_core.u_out.rvalid_q && u_dut.u_core.u_out.is_trailer)
      read_ord_q <= read_ord_q + 1'b1;
  end

  a_read_removed :
  assert property (@(posedge clk) !rst_n || !read_remove || (!read_track.is_trailer &&
      u_props.taken_q[read_slot][read_cand] && u_props.sent_q[read_slot][read_cand] &&
      u_props.needed_q[read_slot][read_side] && (u_dut.u_core.u_out.entry.side == read_side) &&
      !u_dut.u_core.u_out.record.missing[read_side] && u_props.rx_good_q[read_side][u_props.tag_q[read_slot]]));

  // Reachability of a removal, expected to fail
  a_reach_removed :
  assert property (@(posedge clk) !rst_n || !read_remove);

  // Hold registers are loaded only when free
  for (genvar side = 0; side < SbSides; side++) begin : g_hold
    a_hold_free :
    assert property (@(posedge clk) !rst_n || !u_dut.u_core.g_side[side].u_rx.consume ||
        !u_dut.u_core.g_side[side].u_rx.full_q);
  end

endmodule
