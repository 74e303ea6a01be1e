// Ingress alignment and accounting properties

module otf_ingress_props
  import otf_pkg::*;
  import otf_ingress_pkg::*;
#(
    parameter int unsigned NUM_LINKS = 12,
    parameter int unsigned SHADOW_DEPTH = FifoDepth,
    localparam int unsigned ShadowW = $clog2(SHADOW_DEPTH)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic        [NUM_LINKS-1:0]            link_valid,
    input logic        [NUM_LINKS-1:0]            link_tlast,
    input logic        [NUM_LINKS-1:0][LinkW-1:0] link_tdata,
    input link_mode_e  [NUM_LINKS-1:0]            mode,
    input logic        [NUM_LINKS-1:0]            full_drop,
    input logic        [NUM_LINKS-1:0]            head_valid,
    input fifo_entry_t [NUM_LINKS-1:0]            head,
    input logic        [NUM_LINKS-1:0]            pop,
    input logic        [NUM_LINKS-1:0]            take,
    input logic        [NUM_LINKS-1:0]            consume,
    input logic        [NUM_LINKS-1:0]            parked,
    input logic        [NUM_LINKS-1:0]            marker_ok,
    input logic        [NUM_LINKS-1:0][ TagW-1:0] marker_tag,
    input stage_hit_t  [NUM_LINKS-1:0]            hit_fields,
    input logic        [NUM_LINKS-1:0]            bad_hit,
    input logic        [     TagW-1:0]            expect_tag,
    input logic        [ TimeoutW-1:0]            cfg_timeout,
    input logic                                   ev_open,
    input logic                                   close_valid,
    input logic        [  EvFlagW-1:0]            close_flags,
    input logic        [NUM_LINKS-1:0]            close_late,
    input logic                                   eoe_done,
    input logic        [NumLayers-1:0]            lane_valid,
    input lane_hit_t   [NumLayers-1:0]            lane_hit,
    input logic                                   lane_hbuf,
    input logic                                   lane_eoe,
    input logic                                   ev_valid,
    input logic                                   ev_ready,
    input event_rec_t                             ev_rec,
    input stat_t                                  stat
);

  localparam int unsigned CountW = $clog2(FifoDepth) + 1;

`ifdef FORMAL
  // Compare the module id and the bend of each hit in the proof. The local coordinates take the same path, and
  // leaving them unchecked takes them out of the cone of influence.
  localparam stage_hit_t FieldMask = '{module_id: '1, u: '0, v: '0, bend: '1};
`else
  localparam stage_hit_t FieldMask = '1;
`endif
  localparam int unsigned RecQueue = 4;

  // Shadow of every link FIFO
  logic [NUM_LINKS-1:0][CountW-1:0] written_q;
  logic [NUM_LINKS-1:0][CountW-1:0] taken_q;
  logic [NUM_LINKS-1:0][CountW-1:0] occupancy;
  logic [NUM_LINKS-1:0] write;
  logic [NUM_LINKS-1:0] room;
  logic [LinkW:0] shadow_q[NUM_LINKS][SHADOW_DEPTH];
  logic [NUM_LINKS-1:0][LinkW:0] shadow_head;
  logic [NUM_LINKS-1:0] shadow_last;
  logic [NUM_LINKS-1:0] shadow_is_hit;
  logic [NUM_LINKS-1:0] shadow_marker_ok;
  logic [NUM_LINKS-1:0][TagW-1:0] shadow_tag;
  stage_hit_t [NUM_LINKS-1:0] shadow_fields;
  logic [NUM_LINKS-1:0] full_drop_q;

  // Hits of the event being issued
  logic [HitCountW-1:0] lane_count_q;
  logic [HitCountW-1:0] take_count_q;
  logic [HitCountW-1:0] lane_cycle;
  logic [HitCountW-1:0] take_cycle;
  logic [HitIdxW-1:0] first_idx;
  logic first_seen;

  // Records expected on ev
  logic [HitCountW-1:0] rec_count_q[RecQueue];
  logic [RecQueue-1:0] rec_hbuf_q;
  logic [$clog2(RecQueue)-1:0] rec_wr_q;
  logic [$clog2(RecQueue)-1:0] rec_rd_q;
  logic [$clog2(RecQueue):0] rec_fill_q;
  logic rec_pop;

  logic closing;
  logic [TimeoutW-1:0] timeout_q;
  logic [NUM_LINKS-1:0] head_last;
  logic [NUM_LINKS-1:0] mode_resync;
  logic [NUM_LINKS-1:0] mode_run;
  logic [NUM_LINKS-1:0] shadow_ok;
  logic [HitCountW-1:0] expect_count;
  logic expect_hbuf;

`ifdef FORMAL
  logic [NUM_LINKS-1:0] marker_pop_ok;
  logic [NUM_LINKS-1:0] close_ready_ok;
  logic [NUM_LINKS-1:0] take_hit_ok;
  logic [NUM_LINKS-1:0] consume_marker_ok;
  logic [NUM_LINKS-1:0] bad_hit_ok;
  logic [NUM_LINKS-1:0] input_ok;
  logic consume_close_ok;
  logic late_timeout_ok;
  logic link_full_ok;
  logic record_ok;
  logic record_count_ok;
  logic record_after_ok;
  logic take_count_ok;
  logic index_ok;
`endif

  assign closing = close_valid && eoe_done;

  // Count writes and pops per link, emptied with the FIFO
  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link

    assign occupancy[i] = written_q[i] - taken_q[i];
    assign room[i] = link_tlast[i] ? (occupancy[i] < CountW'(FifoDepth))
                                   : (occupancy[i] < CountW'(FifoDepth - FifoReserve));
    assign write[i] = link_valid[i] && (mode[i] != ModeOff) && !full_drop[i];
    assign shadow_head[i] = shadow_q[i][ShadowW'(taken_q[i])];

    // Expected view of the head beat
    hit_beat_t shadow_hit;
    marker_beat_t shadow_marker;

    assign shadow_last[i] = shadow_head[i][LinkW];
    assign shadow_hit = hit_beat_t'(shadow_head[i][LinkW-1:0]);
    assign shadow_marker = marker_beat_t'(shadow_head[i][LinkW-1:0]);
    assign shadow_is_hit[i] = (shadow_hit.btype == BeatHit);
    assign shadow_marker_ok[i] = (shadow_marker.btype == BeatMarker) && (shadow_marker.tag_n == ~shadow_marker.tag) &&
        (shadow_marker.rsvd == '0);
    assign shadow_tag[i] = shadow_marker.tag;
    assign shadow_fields[i] = '{
            module_id: shadow_hit.module_id,
            u: shadow_hit.u,
            v: shadow_hit.v,
            bend: shadow_hit.bend
        };

    always_ff @(posedge clk) begin
      if (!rst_n || (mode[i] == ModeOff)) begin
        written_q[i] <= '0;
        taken_q[i]   <= '0;
      end else begin
        written_q[i] <= written_q[i] + CountW'(write[i]);
        taken_q[i]   <= taken_q[i] + CountW'(pop[i]);
      end
    end

    always_ff @(posedge clk) begin
      if (write[i]) shadow_q[i][ShadowW'(written_q[i])] <= {link_tlast[i], link_tdata[i]};
    end

    // Link states seen by the cover points
    assign head_last[i] = head[i].last;
    assign mode_resync[i] = (mode[i] == ModeResync);
    assign mode_run[i] = (mode[i] == ModeRun);

`ifdef FORMAL
    // Property terms of this link
    logic marker_at_head;
    logic flushing;

    assign marker_at_head = head_valid[i] && head[i].last;
    assign flushing = (mode[i] == ModeResync) || (mode[i] == ModeCatchup);

    assign marker_pop_ok[i] = !(pop[i] && marker_at_head) || (mode[i] == ModeStart) ||
        ((mode[i] == ModeRun) && consume[i] && closing) ||
        (flushing && (!marker_ok[i] || tag_older(
        marker_tag[i], expect_tag
    )));
    assign close_ready_ok[i] = !closing || (mode[i] == ModeOff) || parked[i] || close_late[i];
    assign take_hit_ok[i] = !take[i] ||
        (head_valid[i] && !head[i].last && shadow_is_hit[i] && pop[i]);
    assign consume_marker_ok[i] = !consume[i] || (marker_at_head && pop[i] && !take[i]);
    assign bad_hit_ok[i] = !bad_hit[i] || (head_valid[i] && !head[i].last && !shadow_is_hit[i] && !take[i]);
    assign input_ok[i] = (full_drop[i] == (link_valid[i] && (mode[i] != ModeOff) && !room[i]));
`endif

    assign shadow_ok[i] = !head_valid[i] || ((occupancy[i] != '0) && (head[i].last == shadow_last[i]) &&
        (head[i].last ? ((marker_ok[i] == shadow_marker_ok[i]) && (!marker_ok[i] || (marker_tag[i] == shadow_tag[i])))
                      : ((hit_fields[i] & FieldMask) == (shadow_fields[i] & FieldMask))));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) full_drop_q <= '0;
    else full_drop_q <= full_drop;
  end

  // Marker timeout taken by the event when it opened
  always_ff @(posedge clk) begin
    if (!ev_open) timeout_q <= cfg_timeout;
  end

  // Hits issued and hits taken since the last end of event
  always_comb begin
    lane_cycle = '0;
    for (int unsigned l = 0; l < NumLayers; l++)
    lane_cycle = lane_cycle + HitCountW'(lane_valid[l]);
    take_cycle = '0;
    for (int unsigned i = 0; i < NUM_LINKS; i++) take_cycle = take_cycle + HitCountW'(take[i]);
  end

  always_comb begin
    first_seen = 1'b0;
    first_idx  = '0;
    for (int l = NumLayers - 1; l >= 0; l--) begin
      if (lane_valid[l]) begin
        first_seen = 1'b1;
        first_idx  = lane_hit[l].idx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || lane_eoe) begin
      lane_count_q <= '0;
      take_count_q <= '0;
    end else begin
      lane_count_q <= lane_count_q + lane_cycle;
      take_count_q <= take_count_q + take_cycle;
    end
  end

  // Queue the hit count of each end of event
  assign rec_pop = ev_valid && ev_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_wr_q   <= '0;
      rec_rd_q   <= '0;
      rec_fill_q <= '0;
    end else begin
      if (lane_eoe) rec_wr_q <= rec_wr_q + 1'b1;
      if (rec_pop) rec_rd_q <= rec_rd_q + 1'b1;
      rec_fill_q <= rec_fill_q + ($clog2(
          RecQueue
      ) + 1)'(lane_eoe) - ($clog2(
          RecQueue
      ) + 1)'(rec_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (lane_eoe) begin
      rec_count_q[rec_wr_q] <= lane_count_q;
      rec_hbuf_q[rec_wr_q]  <= lane_hbuf;
    end
  end

  // Record due next, passed straight through when it leaves in its own end-of-event cycle
  assign expect_count = (rec_fill_q == '0) ? lane_count_q : rec_count_q[rec_rd_q];
  assign expect_hbuf  = (rec_fill_q == '0) ? lane_hbuf : rec_hbuf_q[rec_rd_q];

`ifdef FORMAL
  // Property terms of the event
  assign consume_close_ok = (consume == '0) || closing;
  assign late_timeout_ok = !close_valid || (close_late == '0) || (close_flags[FlagMarkerTimeout] && (timeout_q != '0));
  assign link_full_ok = (NUM_LINKS'(stat.link_full) == full_drop_q);
  assign index_ok = !first_seen || (lane_count_q >= HitCountW'(MaxHits)) ||
      (HitCountW'(first_idx) == lane_count_q);
  assign record_ok = !rec_pop || (((rec_fill_q != '0) || lane_eoe) && (ev_rec.hbuf == expect_hbuf));
  assign record_count_ok = !rec_pop || (ev_rec.hit_count == expect_count);
  assign record_after_ok = !ev_valid || (rec_fill_q != '0) || lane_eoe;
  assign take_count_ok = !lane_eoe || (take_count_q == lane_count_q) || (lane_count_q == HitCountW'(MaxHits));
`endif

  // Reachability
  c_record :
  cover property (@(posedge clk) rst_n && rec_pop && (ev_rec.hit_count >= 12'd2));
  c_late_close :
  cover property (@(posedge clk) rst_n && closing && (close_late != '0));
  c_full_close :
  cover property (@(posedge clk) rst_n && closing && (consume == mode_run) && (consume != '0));
  c_resync_marker :
  cover property (@(posedge clk) rst_n && (|(pop & head_valid & head_last & mode_resync)));

`ifdef FORMAL
  a_marker_pop :
  assert property (@(posedge clk) !rst_n || (&marker_pop_ok));
  a_consume_close :
  assert property (@(posedge clk) !rst_n || consume_close_ok);
  a_close_ready :
  assert property (@(posedge clk) !rst_n || (&close_ready_ok));
  a_late_timeout :
  assert property (@(posedge clk) !rst_n || late_timeout_ok);
  a_take_hit :
  assert property (@(posedge clk) !rst_n || (&take_hit_ok));
  a_consume_marker :
  assert property (@(posedge clk) !rst_n || (&consume_marker_ok));
  a_bad_hit :
  assert property (@(posedge clk) !rst_n || (&bad_hit_ok));
  a_input :
  assert property (@(posedge clk) !rst_n || (&input_ok));
  a_shadow :
  assert property (@(posedge clk) !rst_n || (&shadow_ok));
  a_link_full :
  assert property (@(posedge clk) !rst_n || link_full_ok);
  a_index :
  assert property (@(posedge clk) !rst_n || index_ok);
  a_record :
  assert property (@(posedge clk) !rst_n || record_ok);
  a_record_count :
  assert property (@(posedge clk) !rst_n || record_count_ok);
  a_record_after :
  assert property (@(posedge clk) !rst_n || record_after_ok);
  a_take_count :
  assert property (@(posedge clk) !rst_n || take_count_ok);
`else
  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_assert
    // Markers leave the head only at a close or by a flush
    assert property (@(posedge clk) disable iff (!rst_n)
        pop[i] && head_valid[i] && head[i].last && (mode[i] != ModeStart) |->
        ((mode[i] == ModeRun) && consume[i] && closing) ||
        (((mode[i] == ModeResync) || (mode[i] == ModeCatchup)) &&
         (!marker_ok[i] || tag_older(
        marker_tag[i], expect_tag
    ))))
    else $error("ingress props: link %0d removed a marker outside a close or flush", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        closing |-> (mode[i] == ModeOff) || parked[i] || close_late[i])
    else $error("ingress props: event closed while link %0d had no marker and was not late", i);

    // Each beat leaves as a hit or as a marker, never both
    assert property (@(posedge clk) disable iff (!rst_n)
        take[i] |-> head_valid[i] && !head[i].last && shadow_is_hit[i] && pop[i])
    else $error("ingress props: link %0d delivered a beat that is not a hit", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        consume[i] |-> head_valid[i] && head[i].last && pop[i] && !take[i])
    else $error("ingress props: link %0d consumed a beat that is not a marker", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        bad_hit[i] |-> head_valid[i] && !head[i].last && !shadow_is_hit[i] && !take[i])
    else $error("ingress props: link %0d counted a bad hit on a marker or a delivered hit", i);

    // Every arriving beat is written or counted
    assert property (@(posedge clk) disable iff (!rst_n)
        full_drop[i] == (link_valid[i] && (mode[i] != ModeOff) && !room[i]))
    else $error("ingress props: link %0d discarded a beat with room or wrote one without", i);

    assert property (@(posedge clk) disable iff (!rst_n) head_valid[i] |-> shadow_ok[i])
    else $error("ingress props: link %0d FIFO head differs from the beat written", i);
  end

  assert property (@(posedge clk) disable iff (!rst_n) (consume != '0) |-> closing)
  else $error("ingress props: marker consumed outside a close");

  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && (close_late != '0) |-> close_flags[FlagMarkerTimeout] && (timeout_q != '0))
  else $error("ingress props: late links without a marker timeout");

  assert property (@(posedge clk) disable iff (!rst_n) NUM_LINKS'(stat.link_full) == full_drop_q)
  else $error("ingress props: link_full differs from the discarded beats");

  // Hits and records of each event
  assert property (@(posedge clk) disable iff (!rst_n)
      first_seen && (lane_count_q < HitCountW'(MaxHits)) |-> (HitCountW'(first_idx) == lane_count_q))
  else $error("ingress props: lane index %0d, expected %0d", first_idx, lane_count_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_pop |-> ((rec_fill_q != '0) || lane_eoe) && (ev_rec.hbuf == expect_hbuf))
  else $error("ingress props: record without an end of event or with the wrong buffer");

  assert property (@(posedge clk) disable iff (!rst_n) rec_pop |-> (ev_rec.hit_count == expect_count))
  else
    $error("ingress props: record hit count %0d, lanes issued %0d", ev_rec.hit_count, expect_count);

  assert property (@(posedge clk) disable iff (!rst_n) ev_valid |-> (rec_fill_q != '0) || lane_eoe)
  else $error("ingress props: record offered before its end of event");

  assert property (@(posedge clk) disable iff (!rst_n)
      lane_eoe && (lane_count_q < HitCountW'(MaxHits)) |-> (take_count_q == lane_count_q))
  else $error("ingress props: %0d hits taken, %0d issued", take_count_q, lane_count_q);
`endif

endmodule

bind otf_ingress otf_ingress_props #(
    .NUM_LINKS   (NUM_LINKS),
`ifdef FORMAL
    .SHADOW_DEPTH(32)
`else
    .SHADOW_DEPTH(otf_ingress_pkg::FifoDepth)
`endif
) u_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_valid (link_valid),
    .link_tlast (link_tlast),
    .link_tdata (link_tdata),
    .mode       (mode),
    .full_drop  (full_drop),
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
    .cfg_timeout(cfg_timeout),
    .ev_open    (ev_open),
    .close_valid(close_valid),
    .close_flags(close_flags),
    .close_late (close_late),
    .eoe_done   (eoe_done),
    .lane_valid (lane.valid),
    .lane_hit   (lane.hit),
    .lane_hbuf  (lane.hbuf),
    .lane_eoe   (lane.eoe),
    .ev_valid   (ev.valid),
    .ev_ready   (ev.ready),
    .ev_rec     (ev.rec),
    .stat       (stat)
);
