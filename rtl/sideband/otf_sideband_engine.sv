// Sideband wait, decision and release of the buffered events

module otf_sideband_engine
  import otf_pkg::*, otf_sideband_pkg::*;
#(
    localparam int unsigned HoldCountW = $clog2(SbCap + 1)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
           otf_cfg_if.unit                               cfg,
    input  logic                                         take,
    input  logic                                         take_trailer,
    input  logic                                         take_held,
    input  logic           [   TagW-1:0]                 take_tag,
    input  logic                                         take_bank,
    input  logic           [ SbPtrW-1:0]                 wr_ptr,
    input  logic           [SbSides-1:0][  SbCountW-1:0] sent_count,
    input  logic                                         sent_push,
    input  sb_sent_t                                     sent_entry,
    input  logic           [SbSides-1:0]                 hold_full,
    input  logic           [SbSides-1:0][      TagW-1:0] hold_tag,
    input  logic           [SbSides-1:0]                 hold_bad,
    input  logic           [SbSides-1:0][HoldCountW-1:0] hold_count,
    input  sb_track_t      [SbSides-1:0][     SbCap-1:0] hold_tracks,
    output logic           [SbSides-1:0]                 release_hold,
    output logic                                         aux_we,
    output logic           [SbAddrW-1:0]                 aux_addr,
    output sb_aux_t                                      aux_wdata,
    output logic           [ SbPtrW-1:0]                 limit,
    output logic                                         removed,
    output logic           [SbSides-1:0]                 missing,
    output logic                                         idle
);

  localparam int unsigned QueueAddrW = $clog2(SbQueueDepth);
  localparam int unsigned ListAddrW = $clog2(SbBufDepth);
  localparam int unsigned TotalW = SbSentW + 1;

  typedef enum logic [2:0] {
    StIdle,
    StLoad,
    StWait,
    StCompare,
    StFinish
  } state_e;

  state_e state_q;
  logic [SbStampW-1:0] now_q;

  // Open event at the write side
  logic open_q;
  logic open_held_q;
  logic ahead_clear;

  // Trailer stage
  logic new_valid_q;
  logic new_direct_q;
  sb_event_t new_event_q;

  // Event queue
  logic [QueueAddrW:0] queue_wr_q;
  logic [QueueAddrW:0] queue_rd_q;
  logic [QueueAddrW:0] queue_used;
  logic queue_push;
  logic queue_pop;
  sb_event_t queue_rdata;

  // Sent track list
  logic [ListAddrW:0] list_wr_q;
  logic [ListAddrW:0] list_rd_q;
  logic list_read;
  logic list_rvalid_q;
  sb_sent_t list_rdata;

  // Event under decision, whose bank is read from the queue as it loads
  /* verilator lint_off UNUSEDSIGNAL */
  sb_event_t cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SbTimeoutW-1:0] timeout_q;
  logic [SbQoptW-1:0] tol_qopt_q;
  logic [SbPhiW-1:0] tol_phi0_q;
  logic [SbCotW-1:0] tol_cot_q;
  logic [SbZW-1:0] tol_z0_q;
  logic [SbSides-1:0] needed;
  logic [SbSides-1:0] ready_q;
  logic [SbSides-1:0] missing_q;
  logic [SbSides-1:0] ready_now;
  logic [SbSides-1:0] missing_now;
  logic [SbSides-1:0] older_now;
  logic [SbSides-1:0] done_now;
  logic expired;
  logic [TotalW-1:0] total;
  logic [TotalW-1:0] issued_q;
  logic [TotalW-1:0] results_q;
  logic [SbCountW-1:0] removed_q;

  // Match pipeline
  logic match_valid;
  logic [SbAddrW-1:0] match_addr;
  logic match_remove;

  // Releases at a decision
  logic [TagW-1:0] decide_tag;
  logic decide;
  logic [SbSides-1:0] not_newer;

  // Signed tag distance of a held event from an own event
  function automatic logic signed [TagW-1:0] tag_distance(input logic [TagW-1:0] held,
                                                          input logic [TagW-1:0] own);
    return $signed(held - own);
  endfunction

  // Count cycles for the timeouts
  always_ff @(posedge clk) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // Follow the open event at the write side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_held_q <= 1'b0;
    end else if (take) begin
      open_q <= !take_trailer;
      open_held_q <= take_held;
    end
  end

  // Nothing taken before is still waiting for its decision
  assign ahead_clear = (state_q == StIdle) && (queue_used == '0) && !(new_valid_q && !new_direct_q);

  // Stage every trailer, and decide at once an unheld event with nothing ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_valid_q  <= 1'b0;
      new_direct_q <= 1'b0;
    end else begin
      new_valid_q  <= take && take_trailer;
      new_direct_q <= take && take_trailer && !take_held && ahead_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (take && take_trailer) begin
      new_event_q.tag   <= take_tag;
      new_event_q.bank  <= take_bank;
      new_event_q.stamp <= now_q;
      new_event_q.ptr   <= wr_ptr;
      for (int side = 0; side < SbSides; side++) begin
        new_event_q.sent[side] <= SbSentW'(sent_count[side]);
      end
    end
  end

  // Queue the other events in order
  assign queue_push = new_valid_q && !new_direct_q;
  assign queue_used = queue_wr_q - queue_rd_q;
  assign queue_pop  = (state_q == StIdle) && (queue_used != '0);

  otf_ram_1r1w #(
      .Depth(SbQueueDepth),
      .Width($bits(sb_event_t))
  ) u_queue (
      .clk  (clk),
      .we   (queue_push),
      .waddr(queue_wr_q[QueueAddrW-1:0]),
      .wdata(new_event_q),
      .re   (queue_pop),
      .raddr(queue_rd_q[QueueAddrW-1:0]),
      .rdata(queue_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
    end else begin
      if (queue_push) queue_wr_q <= queue_wr_q + 1'b1;
      if (queue_pop) queue_rd_q <= queue_rd_q + 1'b1;
    end
  end

  // List the sent tracks in order
  otf_ram_1r1w #(
      .Depth(SbBufDepth),
      .Width($bits(sb_sent_t))
  ) u_list (
      .clk  (clk),
      .we   (sent_push),
      .waddr(list_wr_q[ListAddrW-1:0]),
      .wdata(sent_entry),
      .re   (list_read),
      .raddr(list_rd_q[ListAddrW-1:0]),
      .rdata(list_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_wr_q <= '0;
      list_rd_q <= '0;
      list_rvalid_q <= 1'b0;
    end else begin
      if (sent_push) list_wr_q <= list_wr_q + 1'b1;
      if (list_read) list_rd_q <= list_rd_q + 1'b1;
      list_rvalid_q <= list_read;
    end
  end

  // Wait for the needed sides
  assign total   = TotalW'(cur_q.sent[SbSideLo]) + TotalW'(cur_q.sent[SbSideHi]);
  assign expired = (now_q - cur_q.stamp) > SbStampW'(timeout_q);

  always_comb begin
    for (int side = 0; side < SbSides; side++) begin
      logic signed [TagW-1:0] distance;
      distance = tag_distance(hold_tag[side], cur_q.tag);
      needed[side] = cur_q.sent[side] != '0;
      ready_now[side] = hold_full[side] && (distance == 0) && !hold_bad[side];
      missing_now[side] = !ready_now[side] && (expired || (hold_full[side] && (distance >= 0)));
      older_now[side] = hold_full[side] && (distance < 0) && !missing_now[side];
      done_now[side] = !needed[side] || ready_q[side] || missing_q[side] || ready_now[side] ||
          missing_now[side];
    end
  end

  // Step through one event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= StIdle;
      ready_q   <= '0;
      missing_q <= '0;
      issued_q  <= '0;
      results_q <= '0;
      removed_q <= '0;
    end else begin
      case (state_q)
        StIdle: begin
          if (queue_pop) state_q <= StLoad;
        end
        StLoad: begin
          ready_q   <= '0;
          missing_q <= '0;
          issued_q  <= '0;
          results_q <= '0;
          removed_q <= '0;
          state_q   <= StWait;
        end
        StWait: begin
          for (int side = 0; side < SbSides; side++) begin
            if (needed[side] && !ready_q[side] && !missing_q[side]) begin
              ready_q[side]   <= ready_now[side];
              missing_q[side] <= missing_now[side];
            end
          end
          if (&done_now) state_q <= (total != '0) ? StCompare : StFinish;
        end
        StCompare: begin
          if (list_read) issued_q <= issued_q + 1'b1;
          if (match_valid) begin
            results_q <= results_q + 1'b1;
            removed_q <= removed_q + SbCountW'(match_remove);
          end
          if (match_valid && (results_q + 1'b1 == total)) state_q <= StFinish;
        end
        StFinish: begin
          state_q <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StLoad) begin
      cur_q <= queue_rdata;
      timeout_q <= cfg.bank[queue_rdata.bank].sb_timeout;
      tol_qopt_q <= cfg.bank[queue_rdata.bank].sb_tol_qopt;
      tol_phi0_q <= cfg.bank[queue_rdata.bank].sb_tol_phi0;
      tol_cot_q <= cfg.bank[queue_rdata.bank].sb_tol_cot;
      tol_z0_q <= cfg.bank[queue_rdata.bank].sb_tol_z0;
    end
  end

  // Compare every sent track of the event with the held tracks of its side
  assign list_read = (state_q == StCompare) && (issued_q != total);

  otf_sideband_match #(
      .AddrW(SbAddrW)
  ) u_match (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (list_rvalid_q),
      .in_beat    (list_rdata.beat),
      .in_side    (list_rdata.side),
      .in_addr    (list_rdata.addr),
      .side_ready (ready_q),
      .hold_count (hold_count),
      .hold_tracks(hold_tracks),
      .tol_qopt   (tol_qopt_q),
      .tol_phi0   (tol_phi0_q),
      .tol_cot    (tol_cot_q),
      .tol_z0     (tol_z0_q),
      .out_valid  (match_valid),
      .out_addr   (match_addr),
      .out_remove (match_remove)
  );

  // Write each track's decision, then the event's beside its trailer
  always_comb begin
    aux_we = 1'b0;
    aux_addr = match_addr;
    aux_wdata = '0;
    if (state_q == StFinish) begin
      aux_we = 1'b1;
      aux_addr = cur_q.ptr[SbAddrW-1:0];
      aux_wdata.count = removed_q;
      aux_wdata.missing = missing_q;
    end else if (match_valid) begin
      aux_we = 1'b1;
      aux_wdata.removed = match_remove;
    end
  end

  // Release every held event up to the decided tag, on both sides
  assign decide = (state_q == StFinish) || (new_valid_q && new_direct_q);
  assign decide_tag = (state_q == StFinish) ? cur_q.tag : new_event_q.tag;

  always_comb begin
    for (int side = 0; side < SbSides; side++) begin
      not_newer[side] = tag_distance(hold_tag[side], decide_tag) <= 0;
      release_hold[side] = hold_full[side] && ((decide && not_newer[side]) ||
          ((state_q == StWait) && needed[side] && !ready_q[side] && !missing_q[side] && older_now[side]));
    end
  end

  // Move the read limit past every event that may leave
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit <= '0;
    end else if (state_q == StFinish) begin
      limit <= cur_q.ptr + 1'b1;
    end else if (ahead_clear) begin
      if (take && !take_held) limit <= wr_ptr + 1'b1;
      else if (!take && open_q && !open_held_q) limit <= wr_ptr;
    end
  end

  // Counter pulses
  assign removed = match_valid && match_remove;
  assign missing = (state_q == StFinish) ? missing_q : '0;

  assign idle = (state_q == StIdle) && (queue_used == '0) && !new_valid_q;

endmodule
