// Ingress alignment formal harness

module otf_ingress_align_formal
  import otf_pkg::*;
  import otf_ingress_pkg::*;
#(
    parameter int unsigned NUM_LINKS   = 4,
    parameter int unsigned TIMEOUT_MAX = 6
) (
    input logic clk,
    input logic rst_n,

    input logic        [  NUM_LINKS-1:0] head_valid,
    input fifo_entry_t [  NUM_LINKS-1:0] head,
    input logic        [  NUM_LINKS-1:0] fifo_empty,
    input logic        [  NUM_LINKS-1:0] loss_pending,
    input logic        [NUM_LINKS/2-1:0] stage_pop,
    input logic                          eoe_go
);

  localparam int unsigned NumLanes = NUM_LINKS / 2;

  logic [NUM_LINKS-1:0] link_enable;
  logic [TimeoutW-1:0] marker_timeout;
  logic started_q;

  link_mode_e [NUM_LINKS-1:0] mode;
  logic [NUM_LINKS-1:0] pop;
  logic [NUM_LINKS-1:0] take;
  logic [NUM_LINKS-1:0] consume;
  stage_hit_t [NUM_LINKS-1:0] hit_fields;
  logic [NUM_LINKS-1:0] parked;
  logic [NUM_LINKS-1:0] marker_ok;
  logic [NUM_LINKS-1:0][TagW-1:0] marker_tag;
  logic [NUM_LINKS-1:0] bad_hit;
  logic [NUM_LINKS-1:0] wrong_layer;
  logic [NUM_LINKS-1:0] bad_marker;
  logic [NUM_LINKS-1:0] stale_marker;

  logic ev_open;
  logic ev_bank;
  logic [TagW-1:0] expect_tag;
  logic close_valid;
  logic [TagW-1:0] close_tag;
  logic [EvFlagW-1:0] close_flags;
  logic [NUM_LINKS-1:0] close_late;
  logic eoe_done_q;

  logic [NumLanes-1:0] stage_valid;
  stage_hit_t [NumLanes-1:0] stage_hit;

  logic event_in;
  logic event_in_bank;
  logic stat_timeout;
  logic stat_mismatch;
  logic stat_jump;
  logic [NUM_LINKS-1:0] close_bad_marker;
  logic [NUM_LINKS-1:0] close_stale_marker;
  logic merge_idle;

  logic [NUM_LINKS-1:0] held_valid_q;
  fifo_entry_t [NUM_LINKS-1:0] held_q;

  // Hold free initial values for the run
  always_ff @(posedge clk) begin
    link_enable <= link_enable;
    marker_timeout <= marker_timeout;
  end

  assume property (@(posedge clk) (link_enable != '0) && (marker_timeout <= TimeoutW'(TIMEOUT_MAX)));

  // Reset in the first cycle only
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk) started_q || !rst_n);
  assume property (@(posedge clk) !started_q || rst_n);

  // Link heads behave as FIFO heads: a head stays until popped, an empty FIFO has no head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_LINKS; i++) begin
        held_valid_q[i] <= head_valid[i] && !pop[i] && (mode[i] != ModeOff);
      end
    end
    held_q <= head;
  end

  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_fifo
    assume property (@(posedge clk) !held_valid_q[i] || (head_valid[i] && (head[i] == held_q[i])));
    assume property (@(posedge clk) !fifo_empty[i] || !head_valid[i]);
    assume property (@(posedge clk) rst_n || !head_valid[i]);
    assume property (@(posedge clk) (mode[i] != ModeOff) || !head_valid[i]);
  end

  // Pop only staged hits
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    assume property (@(posedge clk) !stage_pop[l] || stage_valid[l]);
  end

  // Shipped heads, zippers and alignment
  otf_ingress_merge #(
      .NUM_LINKS(NUM_LINKS)
  ) u_merge (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (1'b1),
      .cfg_bank         (1'b0),
      .cfg_mask         (link_enable),
      .cfg_timeout      (marker_timeout),
      .head_valid       (head_valid),
      .head             (head),
      .fifo_empty       (fifo_empty),
      .loss_pending     (loss_pending),
      .mode             (mode),
      .pop              (pop),
      .take             (take),
      .consume          (consume),
      .hit_fields       (hit_fields),
      .parked           (parked),
      .marker_ok        (marker_ok),
      .marker_tag       (marker_tag),
      .bad_hit          (bad_hit),
      .wrong_layer      (wrong_layer),
      .bad_marker       (bad_marker),
      .stale_marker     (stale_marker),
      .stage_valid      (stage_valid),
      .stage_hit        (stage_hit),
      .stage_pop        (stage_pop),
      .ev_open          (ev_open),
      .ev_bank          (ev_bank),
      .expect_tag       (expect_tag),
      .close_valid      (close_valid),
      .close_tag        (close_tag),
      .close_flags      (close_flags),
      .close_late       (close_late),
      .eoe_done         (eoe_done_q),
      .event_in         (event_in),
      .event_in_bank    (event_in_bank),
      .stat_timeout     (stat_timeout),
      .stat_mismatch    (stat_mismatch),
      .stat_jump        (stat_jump),
      .stat_bad_marker  (close_bad_marker),
      .stat_stale_marker(close_stale_marker),
      .idle             (merge_idle)
  );

  // The end of event follows the close once the lanes have drained
  always_ff @(posedge clk) begin
    if (!rst_n) eoe_done_q <= 1'b0;
    else eoe_done_q <= close_valid && !eoe_done_q && eoe_go && (stage_valid == '0);
  end

  // Alignment properties, the accounting ones are left to the unit harness
  otf_ingress_props #(
      .NUM_LINKS   (NUM_LINKS),
      .SHADOW_DEPTH(2)
  ) u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_valid ('0),
      .link_tlast ('0),
      .link_tdata ('0),
      .mode       (mode),
      .full_drop  ('0),
      .head_valid (head_valid),
      .head       (head),
      .pop        (pop),
      .take       (take),
      .consume    (consume),
      .parked     (parked),
      .marker_ok  (marker_ok),
      .marker_tag (marker_tag),
      .hit_fields (hit_fields),
      .bad_hit    (bad_hit),
      .expect_tag (expect_tag),
      .cfg_timeout(marker_timeout),
      .ev_open    (ev_open),
      .close_valid(close_valid),
      .close_flags(close_flags),
      .close_late (close_late),
      .eoe_done   (eoe_done_q),
      .lane_valid ('0),
      .lane_hit   ('0),
      .lane_hbuf  (1'b0),
      .lane_eoe   (1'b0),
      .ev_valid   (1'b0),
      .ev_ready   (1'b0),
      .ev_rec     ('0),
      .stat       ('0)
  );

  // Strengthening invariants for the induction
  // Alignment state as numbered in otf_ingress_align: Off 0, Start 1, Scan 2, Settle 3, Idle 4, Open 5, Vote 6,
  // Close 7. The vote pipeline has six stages.
  logic [2:0] align_state;
  logic [5:0] vote_stage;
  logic [NUM_LINKS-1:0] marker_held;
  logic [NUM_LINKS-1:0] marker_owed;

  assign align_state = u_merge.u_align.state;
  assign vote_stage  = u_merge.u_align.u_vote.valid_q;

  always_comb begin
    for (int unsigned i = 0; i < NUM_LINKS; i++) begin
      marker_held[i] = held_valid_q[i] && held_q[i].last && (mode[i] == ModeRun);
      marker_owed[i] = (vote_stage[0] && u_merge.u_align.u_vote.snap_q[0].parked[i])
          || (vote_stage[1] && u_merge.u_align.u_vote.snap_q[1].parked[i])
          || (vote_stage[2] && u_merge.u_align.u_vote.snap_q[2].parked[i])
          || (vote_stage[3] && u_merge.u_align.u_vote.snap_q[3].parked[i])
          || (vote_stage[4] && u_merge.u_align.u_vote.snap_q[4].parked[i])
          || (vote_stage[5] && u_merge.u_align.u_vote.out_consume[i])
          || ((align_state == 3'd7) && u_merge.u_align.consume_q[i]);
    end
  end

  // A vote runs only in the vote state, one event at a time
  a_lemma_vote :
  assert property (@(posedge clk) !rst_n || ((align_state == 3'd6)
      ? ((vote_stage != '0) && ((vote_stage & (vote_stage - 1'b1)) == '0)) : (vote_stage == '0)));

  // Every marker counted by the vote stays whole at its head until the close consumes it
  a_lemma_marker :
  assert property (@(posedge clk) !rst_n || ((marker_owed & ~marker_held) == '0));

  // From the trigger to the close, every enabled link keeps its marker at its head or is listed as late
  logic closing_state;

  assign closing_state = (align_state == 3'd6) || (align_state == 3'd7);

  a_lemma_close :
  assert property (@(posedge clk) !rst_n || !closing_state
      || ((link_enable & ~marker_held & ~u_merge.u_align.late_q) == '0));

  // Late links only after the marker timeout has run out, and the close records them as a timeout
  a_lemma_expired :
  assert property (@(posedge clk) !rst_n || ((!u_merge.u_align.expired || (u_merge.u_align.timeout_q != '0))
      && ((u_merge.u_align.late_acc == '0) || u_merge.u_align.expired)));

  a_lemma_late :
  assert property (@(posedge clk) !rst_n || !closing_state
      || ((u_merge.u_align.timed_out_q == (u_merge.u_align.late_q != '0))
          && ((u_merge.u_align.late_q == '0) || (marker_timeout != '0))));

  a_lemma_flag :
  assert property (@(posedge clk) !rst_n || (align_state != 3'd7)
      || (close_flags[FlagMarkerTimeout] == u_merge.u_align.timed_out_q));

  // Both copies of the marker timeout follow the configuration once start-up has begun
  a_lemma_timeout :
  assert property (@(posedge clk) !rst_n || (align_state == 3'd0)
      || ((u_merge.u_align.timeout_q == marker_timeout) && (u_props.timeout_q == marker_timeout)));

  // Only consumed markers are older than the event
  a_lemma_older :
  assert property (@(posedge clk) !rst_n
      || (((u_merge.u_align.u_vote.out_older & ~u_merge.u_align.u_vote.out_consume) == '0)
          && ((u_merge.u_align.older_q & ~u_merge.u_align.consume_q) == '0)));

  // A link outside the link set stays off, and the set is the configured one once start-up has begun
  logic [NUM_LINKS-1:0] link_off;

  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_off
    assign link_off[i] = (mode[i] == ModeOff);
  end

  a_lemma_mask :
  assert property (@(posedge clk) !rst_n || (((~link_enable & ~link_off) == '0)
      && ((align_state == 3'd0) || (u_merge.u_align.mask_q == link_enable))));
endmodule
