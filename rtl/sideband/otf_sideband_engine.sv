// Sideband wait and decision of the events in the buffer

module otf_sideband_engine
  import otf_pkg::*, otf_sideband_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
           otf_cfg_if.unit                                cfg,
    input  logic                                          take,
    input  logic                                          take_trailer,
    input  logic                                          take_held,
    input  logic           [      TagW-1:0]               take_tag,
    input  logic                                          take_bank,
    input  logic           [SbTimeoutW-1:0]               take_timeout,
    input  logic           [    SbPtrW-1:0]               wr_ptr,
    input  logic           [   SbSides-1:0]               send,
    input  logic           [   SbSides-1:0][SbCountW-1:0] sent_count,
    input  sb_track_t                                     beat,
    input  logic           [   SbSides-1:0]               hold_full,
    input  logic           [   SbSides-1:0][    TagW-1:0] hold_tag,
    input  logic           [   SbSides-1:0]               hold_bad,
    input  logic           [   SbSides-1:0]               marker_pending,
    output logic           [   SbSides-1:0]               release_hold,
    output logic           [   SbSides-1:0]               release_stale,
    output logic           [    SbSeqW-1:0]               taken_seq,
    output logic                                          open_held,
    output sb_slot_t       [  SbEvents-1:0]               slots,
    output logic           [  SbEvents-1:0]               decided,
    output sb_record_t     [  SbEvents-1:0]               records,
    output logic           [   SbSides-1:0]               missing,
    output logic                                          idle,
    output logic           [   SbSides-1:0]               list_valid,
    output sb_track_t      [   SbSides-1:0]               list_beat,
    output logic           [  SbIndexW-1:0]               list_index,
    output logic           [   SbQoptW-1:0]               tol_qopt,
    output logic           [    SbPhiW-1:0]               tol_phi0,
    output logic           [    SbCotW-1:0]               tol_cot,
    output logic           [      SbZW-1:0]               tol_z0,
    input  logic           [   SbSides-1:0]               match_valid,
    input  logic           [   SbSides-1:0][SbIndexW-1:0] match_index,
    input  logic           [   SbSides-1:0][   SbCap-1:0] match_hit,
    input  logic           [   SbSides-1:0][   SbCap-1:0] match_theirs
);

  localparam int unsigned ListAddrW = SbSeqW + SbIndexW;
  localparam int unsigned ListDepth = 2 ** ListAddrW;
  localparam logic signed [TagW-1:0] NewerTags = 64;

  typedef enum logic [1:0] {
    StWait,
    StCompare,
    StResolve,
    StCount
  } state_e;

  // Own track result, with its single match and the owner of that pair
  typedef struct packed {
    logic single;
    logic [SbIndexW-1:0] entry;
    logic theirs;
  } own_result_t;

  state_e state_q;
  logic [SbSeqW-1:0] taken_seq_q;
  logic [SbSeqW-1:0] decide_seq_q;
  logic open_held_q;
  sb_slot_t [SbEvents-1:0] slot_q;
  logic [SbEvents-1:0][SbTimerW-1:0] timer_q;
  logic [SbEvents-1:0] decided_q;
  sb_record_t [SbEvents-1:0] record_q;

  // Oldest undecided event
  logic head_valid;
  logic [SbSlotW-1:0] head_slot;
  // The read side uses the buffer fields of the event
  /* verilator lint_off UNUSEDSIGNAL */
  sb_slot_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic expired;
  logic [SbSides-1:0] needed;
  logic [SbSides-1:0] same_now;
  logic [SbSides-1:0] newer_now;
  logic [SbSides-1:0] ready_now;
  logic [SbSides-1:0] missing_now;
  logic [SbSides-1:0] older_now;
  logic [SbSides-1:0] open_side;
  logic [SbSides-1:0] ready_next;
  logic [SbSides-1:0] missing_next;
  logic all_done;
  logic [SbSides-1:0] ready_q;
  logic [SbSides-1:0] missing_q;
  logic finish;
  logic [SbSides-1:0][SbCap-1:0] finish_remove;
  logic [SbCountW-1:0] finish_count;

  // Comparison
  logic [SbSides-1:0][SbSentW-1:0] compare_count_q;
  logic [SbSentW-1:0] issue_q;
  logic [SbSides-1:0][SbSentW-1:0] results_q;
  logic [SbSides-1:0] list_read;
  logic [SbSides-1:0] list_rvalid_q;
  sb_track_t [SbSides-1:0] list_rdata;
  logic [SbIndexW-1:0] issue_index_q;
  logic [SbQoptW-1:0] tol_qopt_q;
  logic [SbPhiW-1:0] tol_phi0_q;
  logic [SbCotW-1:0] tol_cot_q;
  logic [SbZW-1:0] tol_z0_q;
  own_result_t [SbSides-1:0][SbCap-1:0] own_q;
  logic [SbSides-1:0][SbCap-1:0] seen_q;
  logic [SbSides-1:0][SbCap-1:0] multiple_q;
  logic [SbSides-1:0][SbCap-1:0] remove_q;

  // Signed tag distance of a held event from an own event
  function automatic logic signed [TagW-1:0] tag_distance(input logic [TagW-1:0] held,
                                                          input logic [TagW-1:0] own);
    return $signed(held - own);
  endfunction

  // A neighbour up to 64 tags ahead is newer, and further ahead it is stale
  function automatic logic tag_newer(input logic [TagW-1:0] held, input logic [TagW-1:0] own);
    logic signed [TagW-1:0] distance;
    distance = tag_distance(held, own);
    return (distance >= 1) && (distance <= NewerTags);
  endfunction

  function automatic logic tag_stale(input logic [TagW-1:0] held, input logic [TagW-1:0] own);
    return tag_distance(held, own) > NewerTags;
  endfunction

  function automatic logic [SbCountW-1:0] count_ones(input logic [SbSides*SbCap-1:0] bits);
    logic [SbCountW-1:0] total;
    total = '0;
    for (int b = 0; b < SbSides * SbCap; b++) total = total + SbCountW'(bits[b]);
    return total;
  endfunction

  // Enter each taken trailer into the event table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_seq_q <= '0;
      open_held_q <= 1'b0;
    end else if (take) begin
      if (take_trailer) taken_seq_q <= taken_seq_q + 1'b1;
      open_held_q <= take_held && !take_trailer;
    end
  end

  always_ff @(posedge clk) begin
    if (take && take_trailer) begin
      slot_q[taken_seq_q[SbSlotW-1:0]].tag  <= take_tag;
      slot_q[taken_seq_q[SbSlotW-1:0]].bank <= take_bank;
      slot_q[taken_seq_q[SbSlotW-1:0]].held <= take_held;
      slot_q[taken_seq_q[SbSlotW-1:0]].ptr  <= wr_ptr;
      for (int side = 0; side < SbSides; side++) begin
        slot_q[taken_seq_q[SbSlotW-1:0]].sent[side] <= SbSentW'(sent_count[side]);
      end
    end
  end

  // Run each event's deadline from its trailer
  // The timer ends one cycle after the deadline, so that a marker taken at the pins in the deadline
  // cycle is already counted as waiting in its FIFO.
  for (genvar slot = 0; slot < SbEvents; slot++) begin : g_timer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        timer_q[slot]   <= '0;
        decided_q[slot] <= 1'b0;
      end else begin
        if (take && take_trailer && (taken_seq_q[SbSlotW-1:0] == SbSlotW'(slot))) begin
          timer_q[slot]   <= SbTimerW'(take_timeout) + 1'b1;
          decided_q[slot] <= 1'b0;
        end else begin
          if (timer_q[slot] != '0) timer_q[slot] <= timer_q[slot] - 1'b1;
          if (finish && (head_slot == SbSlotW'(slot))) decided_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Keep the own beats of the sent tracks, by event and send index
  for (genvar side = 0; side < SbSides; side++) begin : g_list
    otf_ram_1r1w #(
        .Depth(ListDepth),
        .Width($bits(sb_track_t))
    ) u_list (
        .clk  (clk),
        .we   (send[side]),
        .waddr({taken_seq_q, sent_count[side][SbIndexW-1:0]}),
        .wdata(beat),
        .re   (list_read[side]),
        .raddr({decide_seq_q, issue_q[SbIndexW-1:0]}),
        .rdata(list_rdata[side])
    );
  end

  // Apply the wait rules to the oldest undecided event
  assign head_valid = decide_seq_q != taken_seq_q;
  assign head_slot = decide_seq_q[SbSlotW-1:0];
  assign head = slot_q[head_slot];
  assign expired = timer_q[head_slot] == '0;

  always_comb begin
    for (int side = 0; side < SbSides; side++) begin
      needed[side] = head.sent[side] != '0;
      open_side[side] = needed[side] && !ready_q[side] && !missing_q[side];
      same_now[side] = tag_distance(hold_tag[side], head.tag) == 0;
      newer_now[side] = tag_newer(hold_tag[side], head.tag);
      ready_now[side] = hold_full[side] && same_now[side] && !hold_bad[side];
      missing_now[side] = hold_full[side] ? ((same_now[side] && hold_bad[side]) || newer_now[side]) :
          (expired && !marker_pending[side]);
      older_now[side] = hold_full[side] && !same_now[side] && !newer_now[side];
      ready_next[side] = ready_q[side] || (open_side[side] && ready_now[side]);
      missing_next[side] = missing_q[side] || (open_side[side] && missing_now[side]);
    end
    all_done = &(~needed | ready_next | missing_next);
  end

  // Step through the decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StWait;
      decide_seq_q <= '0;
      ready_q <= '0;
      missing_q <= '0;
    end else begin
      case (state_q)
        StWait: begin
          if (head_valid) begin
            ready_q   <= ready_next;
            missing_q <= missing_next;
            if (all_done && ((ready_next & needed) != '0)) state_q <= StCompare;
          end
        end
        StCompare: begin
          if (results_q == compare_count_q) state_q <= StResolve;
        end
        StResolve: state_q <= StCount;
        StCount:   state_q <= StWait;
        default:   state_q <= StWait;
      endcase
      if (finish) begin
        decide_seq_q <= decide_seq_q + 1'b1;
        ready_q <= '0;
        missing_q <= '0;
      end
    end
  end

  // Decide at once with no side ready, otherwise after the comparison
  assign finish = ((state_q == StWait) && head_valid && all_done && ((ready_next & needed) == '0)) ||
      (state_q == StCount);

  // Compare the sent tracks of every ready side, both sides at once
  always_ff @(posedge clk) begin
    if (state_q == StWait) begin
      for (int side = 0; side < SbSides; side++) begin
        compare_count_q[side] <= ready_next[side] ? head.sent[side] : '0;
      end
      tol_qopt_q <= cfg.bank[head.bank].sb_tol_qopt;
      tol_phi0_q <= cfg.bank[head.bank].sb_tol_phi0;
      tol_cot_q  <= cfg.bank[head.bank].sb_tol_cot;
      tol_z0_q   <= cfg.bank[head.bank].sb_tol_z0;
    end
  end

  always_comb begin
    for (int side = 0; side < SbSides; side++) begin
      list_read[side] = (state_q == StCompare) && (issue_q < compare_count_q[side]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= '0;
      results_q <= '0;
      list_rvalid_q <= '0;
    end else begin
      list_rvalid_q <= list_read;
      if (state_q == StWait) begin
        issue_q   <= '0;
        results_q <= '0;
      end else begin
        if (list_read != '0) issue_q <= issue_q + 1'b1;
        for (int side = 0; side < SbSides; side++) begin
          if (match_valid[side]) results_q[side] <= results_q[side] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_read != '0) issue_index_q <= issue_q[SbIndexW-1:0];
  end

  // Send each own track to the match of its side
  assign list_valid = list_rvalid_q;
  assign list_beat  = list_rdata;
  assign list_index = issue_index_q;
  assign tol_qopt   = tol_qopt_q;
  assign tol_phi0   = tol_phi0_q;
  assign tol_cot    = tol_cot_q;
  assign tol_z0     = tol_z0_q;

  for (genvar side = 0; side < SbSides; side++) begin : g_match
    // Record each own track's single match and count the own matches of each held track
    always_ff @(posedge clk) begin
      if (match_valid[side]) begin
        own_q[side][match_index[side]].single <= (match_hit[side] != '0) &&
            ((match_hit[side] & (match_hit[side] - 1'b1)) == '0);
        own_q[side][match_index[side]].theirs <= (match_hit[side] & match_theirs[side]) != '0;
        for (int entry = 0; entry < SbCap; entry++) begin
          if (match_hit[side][entry]) own_q[side][match_index[side]].entry <= SbIndexW'(entry);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (state_q == StWait) begin
        seen_q[side] <= '0;
        multiple_q[side] <= '0;
      end else if (match_valid[side]) begin
        seen_q[side] <= seen_q[side] | match_hit[side];
        multiple_q[side] <= multiple_q[side] | (seen_q[side] & match_hit[side]);
      end
    end

    // Remove the own track of a one-to-one pair that belongs to the neighbour
    always_ff @(posedge clk) begin
      if (state_q == StResolve) begin
        for (int own = 0; own < SbCap; own++) begin
          remove_q[side][own] <= (SbSentW'(own) < compare_count_q[side]) && own_q[side][own].single &&
              own_q[side][own].theirs && !multiple_q[side][own_q[side][own].entry];
        end
      end
    end
  end

  // Write the decision and release every held event up to the decided tag
  assign finish_remove = (state_q == StCount) ? remove_q : '0;
  assign finish_count  = count_ones(finish_remove);

  always_ff @(posedge clk) begin
    if (finish) begin
      record_q[head_slot].remove  <= finish_remove;
      record_q[head_slot].count   <= finish_count;
      record_q[head_slot].missing <= missing_next & needed;
    end
  end

  always_comb begin
    for (int side = 0; side < SbSides; side++) begin
      release_hold[side] = hold_full[side] && ((finish && !newer_now[side]) ||
          ((state_q == StWait) && head_valid && open_side[side] && older_now[side]));
      release_stale[side] = release_hold[side] && tag_stale(hold_tag[side], head.tag);
    end
  end

  // Outputs
  assign taken_seq = taken_seq_q;
  assign open_held = open_held_q;
  assign slots = slot_q;
  assign decided = decided_q;
  assign records = record_q;
  assign missing = finish ? (missing_next & needed) : '0;
  assign idle = !head_valid && (state_q == StWait);

endmodule
