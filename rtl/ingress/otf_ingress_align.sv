// Ingress event alignment

module otf_ingress_align
  import otf_pkg::*;
  import otf_ingress_pkg::*;
#(
    parameter int unsigned NUM_LINKS = 12
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 cfg_enable,
    input  logic                                 cfg_bank,
    input  logic       [NUM_LINKS-1:0]           cfg_mask,
    input  logic       [ TimeoutW-1:0]           cfg_timeout,
    input  logic       [NUM_LINKS-1:0]           head_valid,
    input  logic       [NUM_LINKS-1:0]           fifo_empty,
    input  logic       [NUM_LINKS-1:0]           parked,
    input  logic       [NUM_LINKS-1:0]           marker_ok,
    input  logic       [NUM_LINKS-1:0][TagW-1:0] marker_tag,
    input  logic       [NUM_LINKS-1:0]           marker_loss,
    input  logic       [NUM_LINKS-1:0]           first_marker,
    input  logic       [NUM_LINKS-1:0]           flush_stop,
    input  logic       [NUM_LINKS-1:0]           catchup_end,
    input  logic       [  EvFlagW-1:0]           flag_pulse,
    output link_mode_e [NUM_LINKS-1:0]           mode,
    output logic                                 ev_open,
    output logic                                 ev_bank,
    output logic       [     TagW-1:0]           expect_tag,
    output logic                                 expect_hold,
    output logic       [NUM_LINKS-1:0]           consume,
    output logic                                 close_valid,
    output logic       [     TagW-1:0]           close_tag,
    output logic       [  EvFlagW-1:0]           close_flags,
    output logic       [NUM_LINKS-1:0]           close_late,
    input  logic                                 eoe_done,
    output logic                                 event_in,
    output logic                                 event_in_bank,
    output logic                                 stat_timeout,
    output logic                                 stat_mismatch,
    output logic                                 stat_jump,
    output logic       [NUM_LINKS-1:0]           stat_bad_marker,
    output logic       [NUM_LINKS-1:0]           stat_stale_marker,
    output logic                                 idle
);

  localparam int unsigned LinkIdxW = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;

  typedef enum logic [2:0] {
    StOff,
    StStart,
    StScan,
    StSettle,
    StIdle,
    StOpen,
    StVote,
    StClose
  } state_e;

  state_e state;
  link_mode_e [NUM_LINKS-1:0] mode_q;
  logic [NUM_LINKS-1:0] mask_q;

  logic [TimeoutW-1:0] timeout_q;
  logic [TimeoutW-1:0] remaining;
  logic timer_on;
  logic timer_start;
  logic timer_fire;

  logic [NUM_LINKS-1:0][TagW-1:0] first_tag;
  logic [NUM_LINKS-1:0] first_ok;
  logic [LinkIdxW-1:0] scan_idx;
  logic [TagW-1:0] newest;
  logic newest_ok;

  logic [NUM_LINKS-1:0] waiting;
  logic [NUM_LINKS-1:0] running;
  logic [NUM_LINKS-1:0] join_links;
  logic [NUM_LINKS-1:0] leave_links;
  logic enable_ok;
  logic all_waiting;
  logic all_parked;
  logic open_now;
  logic trigger;
  logic closing;

  logic vote_valid;
  logic [TagW-1:0] vote_tag;
  logic [NUM_LINKS-1:0] vote_consume;
  logic [NUM_LINKS-1:0] vote_older;
  logic [NUM_LINKS-1:0] vote_malformed;
  logic vote_mismatch;
  logic vote_jump;
  logic vote_loss;

  logic expired;
  logic [NUM_LINKS-1:0] late_now;
  logic [NUM_LINKS-1:0] late_acc;
  logic [NUM_LINKS-1:0] late_q;
  logic timed_out_q;
  logic [NUM_LINKS-1:0] older_q;
  logic [NUM_LINKS-1:0] malformed_q;
  logic [NUM_LINKS-1:0] consume_q;
  logic mismatch_q;
  logic jump_q;
  logic [EvFlagW-1:0] flags_cur;
  logic [EvFlagW-1:0] flags_next;

  // Link status seen by the state machine
  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_status
    assign waiting[i] = (mode_q[i] == ModeWait);
    assign running[i] = (mode_q[i] == ModeRun);
  end

  assign enable_ok = cfg_enable && (cfg_mask != '0);
  assign join_links = cfg_mask & ~mask_q;
  assign leave_links = mask_q & ~cfg_mask;
  assign all_waiting = &(waiting | ~mask_q);
  assign all_parked = &(parked | ~mask_q);
  assign open_now = (state == StIdle) && enable_ok && (|(mask_q & running & head_valid));

  // Past the timeout, a link whose FIFO runs dry before its marker is late
  assign late_now = (expired || timer_fire) ? (mask_q & ~parked & fifo_empty) : '0;
  assign trigger = (state == StOpen) &&
                   (all_parked || ((expired || timer_fire) && (&(~mask_q | parked | late_acc | late_now))));
  assign closing = (state == StClose) && eoe_done;

  // Marker timeout from the first marker at a head, seen through a register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_start <= 1'b0;
    end else begin
      timer_start <= ((state == StOpen) && (|(mask_q & parked))) ||
                     ((state == StStart) && (|(mask_q & waiting)));
    end
  end

  assign timer_fire = timer_on && (remaining == '0) && (timeout_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || !((state == StOpen) || (state == StStart))) begin
      timer_on  <= 1'b0;
      remaining <= '0;
    end else if (!timer_on && timer_start) begin
      timer_on  <= 1'b1;
      remaining <= timeout_q - 1'b1;
    end else if (timer_on && (remaining != '0)) begin
      remaining <= remaining - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (state != StOpen) || trigger) begin
      expired  <= 1'b0;
      late_acc <= '0;
    end else begin
      expired  <= expired || timer_fire;
      late_acc <= late_acc | late_now;
    end
  end

  // Event state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StOff;
    end else begin
      unique case (state)
        StOff: if (enable_ok) state <= StStart;
        StStart: begin
          if (!enable_ok) state <= StOff;
          else if (all_waiting || timer_fire) state <= StScan;
        end
        StScan: if (scan_idx == LinkIdxW'(NUM_LINKS - 1)) state <= StSettle;
        StSettle: state <= newest_ok ? StIdle : StStart;
        StIdle: begin
          if (!enable_ok) state <= StOff;
          else if (open_now) state <= StOpen;
        end
        StOpen: if (trigger) state <= StVote;
        StVote: if (vote_valid) state <= StClose;
        StClose: if (eoe_done) state <= StIdle;
        default: state <= StOff;
      endcase
    end
  end

  // Link set follows the active bank between events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if ((state == StOff) || (state == StStart) || (state == StIdle)) begin
      mask_q <= cfg_mask;
    end
  end

  // Timeout and bank of the event, sampled when it opens
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_q <= '0;
      ev_bank   <= 1'b0;
    end else if (open_now || ((state == StOff) && enable_ok)) begin
      timeout_q <= cfg_timeout;
      ev_bank   <= cfg_bank;
    end
  end

  // Link modes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q <= '{default: ModeOff};
    end else begin
      for (int unsigned i = 0; i < NUM_LINKS; i++) begin
        // Transitions made by the link head
        if (first_marker[i]) mode_q[i] <= ModeWait;
        if (flush_stop[i] || catchup_end[i]) mode_q[i] <= ModeRun;

        // Transitions made by the event state, which take priority
        unique case (state)
          StOff: begin
            mode_q[i] <= (enable_ok && cfg_mask[i]) ? ModeStart : ModeOff;
          end
          StStart: begin
            if (!enable_ok || leave_links[i]) mode_q[i] <= ModeOff;
            else if (join_links[i]) mode_q[i] <= ModeStart;
          end
          StSettle: begin
            if (!newest_ok) begin
              mode_q[i] <= mask_q[i] ? ModeStart : ModeOff;
            end else if (mask_q[i]) begin
              mode_q[i] <= (waiting[i] && first_ok[i] && (first_tag[i] == newest)) ? ModeRun
                                                                                  : ModeCatchup;
            end
          end
          StIdle: begin
            if (!enable_ok || leave_links[i]) mode_q[i] <= ModeOff;
            else if (join_links[i]) mode_q[i] <= ModeCatchup;
          end
          StOpen: begin
            if (late_now[i]) mode_q[i] <= ModeResync;
          end
          StClose: begin
            if (eoe_done && older_q[i]) mode_q[i] <= ModeResync;
          end
          default: ;
        endcase
      end
    end
  end

  // First marker of each link in start-up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_ok <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_LINKS; i++) begin
        if (first_marker[i]) begin
          first_ok[i] <= marker_ok[i];
        end else if ((state == StOff) || ((state == StSettle) && !newest_ok)) begin
          first_ok[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_LINKS; i++) begin
      if (first_marker[i]) first_tag[i] <= marker_tag[i];
    end
  end

  // Newest first tag, taken in link order
  always_ff @(posedge clk) begin
    if (!rst_n || (state != StScan)) begin
      scan_idx <= '0;
    end else begin
      scan_idx <= scan_idx + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (state == StStart)) begin
      newest_ok <= 1'b0;
      newest    <= '0;
    end else if ((state == StScan) && mask_q[scan_idx] && waiting[scan_idx] && first_ok[scan_idx] &&
                 (!newest_ok || tag_newer(
            first_tag[scan_idx], newest
        ))) begin
      newest_ok <= 1'b1;
      newest    <= first_tag[scan_idx];
    end
  end

  // Expected tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_tag <= '0;
    end else if ((state == StSettle) && newest_ok) begin
      expect_tag <= newest + 1'b1;
    end else if (closing) begin
      expect_tag <= close_tag + 1'b1;
    end
  end

  // Vote on the markers at the close
  otf_ingress_vote #(
      .NUM_LINKS(NUM_LINKS)
  ) u_vote (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (trigger),
      .in_parked    (parked & mask_q),
      .in_ok        (marker_ok),
      .in_tag       (marker_tag),
      .in_loss      (marker_loss),
      .in_expect    (expect_tag),
      .out_valid    (vote_valid),
      .out_tag      (vote_tag),
      .out_consume  (vote_consume),
      .out_older    (vote_older),
      .out_malformed(vote_malformed),
      .out_mismatch (vote_mismatch),
      .out_jump     (vote_jump),
      .out_loss     (vote_loss)
  );

  // Close record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_q      <= '0;
      timed_out_q <= 1'b0;
    end else if (trigger) begin
      late_q      <= late_acc | late_now;
      timed_out_q <= (late_acc | late_now) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      consume_q   <= '0;
      older_q     <= '0;
      malformed_q <= '0;
      mismatch_q  <= 1'b0;
      jump_q      <= 1'b0;
      close_tag   <= '0;
      close_flags <= '0;
    end else if ((state == StVote) && vote_valid) begin
      consume_q                      <= vote_consume;
      older_q                        <= vote_older;
      malformed_q                    <= vote_malformed;
      mismatch_q                     <= vote_mismatch;
      jump_q                         <= vote_jump;
      close_tag                      <= vote_tag;
      close_flags                    <= flags_cur;
      close_flags[FlagLinkFull]      <= flags_cur[FlagLinkFull] || vote_loss;
      close_flags[FlagMarkerTimeout] <= timed_out_q;
      close_flags[FlagBadMarker]     <= flags_cur[FlagBadMarker] || (|vote_malformed);
      close_flags[FlagTagMismatch]   <= vote_mismatch;
      close_flags[FlagTagJump]       <= vote_jump;
    end
  end

  // Flags of the open event and of the next one
  always_ff @(posedge clk) begin
    if (!rst_n || (state == StOff) || (state == StStart)) begin
      flags_cur  <= '0;
      flags_next <= '0;
    end else if (closing) begin
      flags_cur <= flags_next | flag_pulse;
      flags_cur[FlagLinkResync] <= (|late_q) || (|older_q);
      flags_next <= '0;
    end else if ((state == StVote) || (state == StClose)) begin
      flags_next <= flags_next | flag_pulse;
    end else begin
      flags_cur <= flags_cur | flag_pulse;
    end
  end

  // Counter pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_in          <= 1'b0;
      event_in_bank     <= 1'b0;
      stat_timeout      <= 1'b0;
      stat_mismatch     <= 1'b0;
      stat_jump         <= 1'b0;
    end else begin
      event_in          <= open_now;
      event_in_bank     <= cfg_bank;
      stat_timeout      <= closing && timed_out_q;
      stat_mismatch     <= closing && mismatch_q;
      stat_jump         <= closing && jump_q;
    end
  end

  // Count removed markers in the closing cycle itself
  // Their links are parked until then and count nothing at the head, whereas from the next cycle on a
  // resynchronised link can discard an older marker and pulse the same counter bit.
  assign stat_bad_marker = closing ? malformed_q : '0;
  assign stat_stale_marker = closing ? older_q : '0;

  assign mode = mode_q;
  assign ev_open = (state == StOpen);
  assign consume = closing ? consume_q : '0;
  assign close_valid = (state == StClose);
  assign close_late = late_q;
  assign idle = !((state == StOpen) || (state == StVote) || (state == StClose));

  // Hold flushes at their markers from the trigger cycle on
  // A late link that stopped at its marker in the trigger cycle would miss the vote's snapshot and keep that
  // marker at its head past the close.
  assign expect_hold = trigger || (state == StVote) || (state == StClose);

endmodule
