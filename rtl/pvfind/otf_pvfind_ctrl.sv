// Vertex finder word and trailer control

module otf_pvfind_ctrl
  import otf_pkg::*, otf_pvfind_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
           otf_cfg_if.unit            cfg,
           otf_word_if.dst            in,
    output logic           [OutW-1:0] out_tdata,
    output logic                      out_tvalid,
    output logic                      out_tlast,
    input  logic                      out_tready,
    output stat_t                     stat,
    output logic                      idle,

    // Track words to the histogram, cleared after each event
    output logic                                       hist_clear,
    output logic                                       hist_valid,
    output logic signed [         15:0]                hist_z0,
    output logic signed [         15:0]                hist_qopt,
    output logic                                       hist_sat,
    output logic        [ PvShiftW-1:0]                hist_shift,
    output logic        [PvBuckets-1:0][PvWeightW-1:0] hist_weights,

    // Settings of the held trailer's search, and its result
    output logic        [PvWindowW-1:0] search_window,
    output logic        [ PvShiftW-1:0] search_shift,
    output logic        [   PvSumW-1:0] search_min_sum,
    input  logic signed [     PvZW-1:0] vtx_z0,
    input  logic        [   PvSumW-1:0] vtx_sum,
    input  logic        [ PvCountW-1:0] vtx_tracks,
    input  logic                        no_vertex
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned WaitW = $clog2(PvSearchLatency);

  // Input words
  trailer_word_t in_trailer;
  // Only z0, q/pT and the sat flag of a track word are read
  /* verilator lint_off UNUSEDSIGNAL */
  track_word_t in_track;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_is_trailer;
  logic ready_q;
  logic take;
  logic take_held;
  logic push;
  logic [OutW-1:0] pass_word;

  // Word stage ahead of the histogram
  logic track_q;
  logic signed [15:0] z0_q;
  logic signed [15:0] qopt_q;
  logic sat_q;
  logic bank_q;

  // Held trailer and its search settings
  logic hold_q;
  logic [WaitW-1:0] wait_q;
  logic result_ready;
  trailer_word_t trailer_q;
  trailer_word_t trailer_out;
  logic search_bank_q;
  logic [PvWindowW-1:0] window_q;
  logic [PvShiftW-1:0] shift_q;
  logic [PvSumW-1:0] min_sum_q;
  logic clear_q;
  logic dirty_q;

  // Output FIFO and register
  logic out_room;
  logic held_leaves;
  logic out_empty;

  // Counter pulses
  // Only the vertex flag of the outgoing trailer is needed
  /* verilator lint_off UNUSEDSIGNAL */
  trailer_word_t out_trailer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic event_out_q;
  logic event_out_bank_q;
  logic event_vertex_q;

  // Sort the words, holding a sent event's trailer for the search
  assign in_trailer = trailer_word_t'(in.word);
  assign in_track = track_word_t'(in.word);
  assign in_is_trailer = in.word[OutW-1];
  assign in.ready = rst_n && ready_q;
  assign take = in.valid && in.ready;
  assign take_held = take && in_is_trailer && !in_trailer.flags[FlagDropped];
  assign push = take && !take_held;

  // A dropped trailer passes with the vertex fields cleared and NO_VERTEX set
  always_comb begin
    trailer_word_t word;
    word = in_trailer;
    if (in_is_trailer) begin
      word.vtx_z0 = '0;
      word.vtx_sum = '0;
      word.vtx_tracks = '0;
      word.flags[FlagNoVertex] = 1'b1;
    end
    pass_word = word;
  end

  // Take words while the FIFO has room and no trailer is held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b1;
    end else begin
      ready_q <= !take_held && !(hold_q && !held_leaves) && out_room;
    end
  end

  // Register the track fields for the histogram
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q <= 1'b0;
    end else begin
      track_q <= take && !in_is_trailer;
    end
  end

  always_ff @(posedge clk) begin
    z0_q   <= in_track.z0;
    qopt_q <= in_track.qopt;
    sat_q  <= in_track.flag_sat;
    bank_q <= in.bank;
  end

  // Track fields and their bank's settings to the histogram
  assign hist_clear = clear_q;
  assign hist_valid = track_q;
  assign hist_z0 = z0_q;
  assign hist_qopt = qopt_q;
  assign hist_sat = sat_q;
  assign hist_shift = cfg.bank[bank_q].pv_bin_shift;
  assign hist_weights = cfg.bank[bank_q].pv_weight;

  // Hold the trailer and the settings of its bank
  always_ff @(posedge clk) begin
    if (take_held) begin
      trailer_q <= in_trailer;
      search_bank_q <= in.bank;
      window_q <= cfg.bank[in.bank].pv_window;
      shift_q <= cfg.bank[in.bank].pv_bin_shift;
      min_sum_q <= cfg.bank[in.bank].pv_min_sum;
    end
  end

  // Count the cycles since the trailer was taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      wait_q <= '0;
    end else begin
      if (take_held) hold_q <= 1'b1;
      else if (held_leaves) hold_q <= 1'b0;
      if (take_held) wait_q <= WaitW'(1);
      else if (hold_q && (wait_q != WaitW'(PvSearchLatency - 1))) wait_q <= wait_q + 1'b1;
    end
  end

  assign result_ready = hold_q && (wait_q == WaitW'(PvSearchLatency - 1));

  // Clear the histogram in the cycle after the trailer has left
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
      dirty_q <= 1'b0;
    end else begin
      clear_q <= held_leaves;
      dirty_q <= (take && !in_is_trailer) || (dirty_q && !clear_q);
    end
  end

  // Settings of the held trailer's search
  assign search_window  = window_q;
  assign search_shift   = shift_q;
  assign search_min_sum = min_sum_q;

  // Write the vertex into the held trailer
  always_comb begin
    trailer_out = trailer_q;
    trailer_out.vtx_z0 = vtx_z0;
    trailer_out.vtx_sum = vtx_sum;
    trailer_out.vtx_tracks = vtx_tracks;
    trailer_out.flags[FlagNoVertex] = no_vertex;
  end

  // Queue the passing words and offer the held trailer once the FIFO has drained
  // The side bit of each word is its tlast.
  otf_out_fifo #(
      .DEPTH(FifoDepth)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (push),
      .in_word    (pass_word),
      .in_side    (in_is_trailer),
      .room       (out_room),
      .held_valid (result_ready),
      .held_word  (trailer_out),
      .held_side  (1'b1),
      .held_leaves(held_leaves),
      .out_valid  (out_tvalid),
      .out_word   (out_tdata),
      .out_side   (out_tlast),
      .out_ready  (out_tready),
      .empty      (out_empty)
  );

  // Report each sent event when its trailer leaves
  assign out_trailer = trailer_word_t'(out_tdata);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_out_q <= 1'b0;
      event_vertex_q <= 1'b0;
    end else begin
      event_out_q <= held_leaves;
      event_vertex_q <= held_leaves && !out_trailer.flags[FlagNoVertex];
    end
  end

  always_ff @(posedge clk) begin
    event_out_bank_q <= search_bank_q;
  end

  always_comb begin
    stat = '0;
    stat.event_out = event_out_q;
    stat.event_out_bank = event_out_q && event_out_bank_q;
    stat.event_vertex = event_vertex_q;
  end

  assign idle = out_empty && !hold_q && !dirty_q && !clear_q;

endmodule
