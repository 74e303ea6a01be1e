// Ingress unit test bench for one link count

module tb_ingress_bench #(
    parameter int unsigned NL = 12
) (
    input  logic start,
    output logic done,
    output int   error_count
);
  import otf_pkg::*;

  localparam int unsigned NLanes = NL / 2;
  localparam int unsigned FieldW = ModuleW + LocalUW + LocalVW + BendW;

  typedef logic [FieldW-1:0] field_t;

  typedef struct packed {
    logic last;
    logic loss;
    logic [LinkW-1:0] data;
  } sbeat_t;

  typedef struct {
    logic last;
    logic [LinkW-1:0] data;
    longint at;
  } txbeat_t;

  typedef struct packed {
    field_t fields;
    logic [HitIdxW-1:0] idx;
  } got_hit_t;

  // Expected event from the reference
  class exp_event;
    logic [TagW-1:0] tag;
    logic [EvFlagW-1:0] flags;
    logic [NL-1:0] late;
    int hit_count;
    int total_hits;
    logic bank;
    field_t lanes[NLanes][$];
  endclass

  // Event seen at the ports
  class got_event;
    longint eoe_cycle;
    logic hbuf;
    logic bank;
    int hits;
    got_hit_t lanes[NLanes][$];
  endclass

  // Clock, reset and ports
  logic clk;
  logic rst_n;
  logic [NL-1:0][LinkW-1:0] link_tdata;
  logic [NL-1:0] link_valid;
  logic [NL-1:0] link_tlast;
  stat_t stat;
  logic idle;
  longint cycle;

  otf_cfg_if cfg ();
  otf_lane_if lane ();
  otf_event_if ev ();
  otf_fill_ctl_if fill ();

  otf_ingress #(
      .NUM_LINKS(NL)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_tdata(link_tdata),
      .link_valid(link_valid),
      .link_tlast(link_tlast),
      .cfg       (cfg),
      .lane      (lane),
      .ev        (ev),
      .fill      (fill),
      .stat      (stat),
      .idle      (idle)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Test state
  otf_tb_verdict_pkg::ErrorLog errors = new();
  int case_count;
  string case_name;

  txbeat_t txq[NL][$];
  bit drive_en;
  int gap_pct;
  int stall_pct;
  int stall_max;
  int hold_pct;
  int ready_pct;
  bit force_stall;

  sbeat_t seg[NL][$];
  bit seg_mask[NL];
  bit pend_v[NL];
  sbeat_t pend[NL];
  bit lossflag[NL];
  int drops[NL];
  int accepted[NL];

  got_event got_q[$];
  got_event cur;
  event_rec_t rec_q[$];
  int next_idx;
  int epoch_events;

  logic [NL-1:0] late_hint[int];
  logic [NL-1:0] join_hint[int];
  logic [NL-1:0] leave_hint[int];
  logic [NL-1:0] drained_hint[int];
  logic [NL-1:0] voted_hint[int];
  bit watch_votes;
  bit check_counts;

  int cnt_bad_hit[NL];
  int cnt_bad_marker[NL];
  int cnt_stale[NL];
  int cnt_wrong;
  int cnt_cap;
  int cnt_timeout;
  int cnt_mismatch;
  int cnt_jump;
  int cnt_event_in;

  int exp_bad_hit[NL];
  int exp_bad_marker[NL];
  int exp_stale[NL];
  int exp_wrong;
  int exp_cap;
  int exp_timeout;
  int exp_mismatch;
  int exp_jump;

  typedef struct {
    logic   b;
    longint at;
  } release_t;
  release_t rel_q[$];
  int stall_left;

  exp_event exp_q[$];
  longint marker_cycle[int];
  logic [GeomBlocks-1:0][LayerW-1:0] blk;
  logic [NL-1:0] mask;
  logic [NL-1:0] start_mask;
  int uniq;

  // Beat encodings
  function automatic logic [LinkW-1:0] hit_beat(int link, int block, logic [1:0] btype = 2'b00);
    hit_beat_t h;
    h.btype = beat_type_e'(btype);
    h.module_id = {4'(block), 8'($urandom_range(255))};
    h.u = 16'({4'(link), 12'(uniq)});
    h.v = 16'($urandom);
    h.bend = 8'($urandom);
    h.rsvd = '0;
    uniq++;
    return LinkW'(h);
  endfunction

  function automatic logic [LinkW-1:0] marker_beat(logic [TagW-1:0] tag, bit malformed = 0);
    marker_beat_t m;
    m.btype = BeatMarker;
    m.rsvd  = '0;
    m.tag   = tag;
    m.tag_n = malformed ? tag : ~tag;
    return LinkW'(m);
  endfunction

  function automatic int good_block(int link);
    return 2 * (link / 2) + $urandom_range(1);
  endfunction

  // Queue beats on one link
  task automatic send_hits(int link, int n, longint at);
    for (int k = 0; k < n; k++) begin
      txq[link].push_back('{last: 1'b0, data: hit_beat(link, good_block(link)), at: at});
    end
  endtask

  task automatic send_raw(int link, logic [LinkW-1:0] data, logic last, longint at);
    txq[link].push_back('{last: last, data: data, at: at});
  endtask

  task automatic send_marker(int link, logic [TagW-1:0] tag, longint at, bit malformed = 0);
    txq[link].push_back('{last: 1'b1, data: marker_beat(tag, malformed), at: at});
  endtask

  // One event on every listed link, with random length and skew
  task automatic send_event(logic [TagW-1:0] tag, longint at, logic [NL-1:0] links, int max_hits);
    for (int i = 0; i < NL; i++) begin
      if (links[i]) begin
        longint t;
        t = at + longint'($urandom_range(40));
        send_hits(i, $urandom_range(max_hits), t);
        send_marker(i, tag, t);
      end
    end
  endtask

  function automatic bit tx_empty();
    for (int i = 0; i < NL; i++) if (txq[i].size() != 0) return 0;
    return 1;
  endfunction

  // Link drivers; every driven beat is transferred
  always @(posedge clk) begin
    for (int i = 0; i < NL; i++) begin
      if (rst_n && drive_en && (txq[i].size() != 0) && (txq[i][0].at <= cycle) && ($urandom_range(
              99
          ) >= gap_pct)) begin
        link_valid[i] <= 1'b1;
        if (txq[i][0].last) marker_cycle[int'(txq[i][0].data[TagW-1:0])] = cycle + 1;
        link_tlast[i] <= txq[i][0].last;
        link_tdata[i] <= txq[i][0].data;
        void'(txq[i].pop_front());
      end else begin
        link_valid[i] <= 1'b0;
        link_tlast[i] <= 1'b0;
        link_tdata[i] <= 'x;
      end
    end
  end

  // Accepted streams; a full FIFO reports its discard one cycle later
  always @(posedge clk) begin
    for (int i = 0; i < NL; i++) begin
      if (pend_v[i]) begin
        if (stat.link_full[i]) begin
          lossflag[i] = 1'b1;
          drops[i]++;
        end else begin
          pend[i].loss = lossflag[i];
          lossflag[i]  = 1'b0;
          seg[i].push_back(pend[i]);
          accepted[i]++;
        end
        pend_v[i] = 1'b0;
      end else if (rst_n && stat.link_full[i]) begin
        errors.error($sformatf("link %0d reported a discard without a beat", i));
      end

      // A link outside the set has its FIFO emptied, and its pending loss mark with it
      if (!seg_mask[i]) lossflag[i] = 1'b0;

      if (rst_n && link_valid[i] && seg_mask[i]) begin
        pend[i]   = '{last: link_tlast[i], loss: 1'b0, data: link_tdata[i]};
        pend_v[i] = 1'b1;
      end
    end
  end

  // Fill control, record ready and buffer releases
  always @(posedge clk) begin
    if (!rst_n) begin
      fill.ready <= 1'b0;
      fill.hold <= 1'b0;
      fill.release_valid <= 1'b0;
      fill.release_buf <= 1'b0;
      ev.ready <= 1'b0;
      stall_left = 80;
    end else begin
      if (force_stall) begin
        fill.ready <= 1'b0;
      end else if (stall_left > 0) begin
        stall_left--;
        fill.ready <= 1'b0;
      end else if ($urandom_range(99) < stall_pct) begin
        stall_left = $urandom_range(stall_max);
        fill.ready <= 1'b0;
      end else begin
        fill.ready <= 1'b1;
      end
      fill.hold <= ($urandom_range(99) < hold_pct);
      ev.ready  <= ($urandom_range(99) < ready_pct);
      if ((rel_q.size() != 0) && (rel_q[0].at <= cycle)) begin
        fill.release_valid <= 1'b1;
        fill.release_buf   <= rel_q[0].b;
        void'(rel_q.pop_front());
      end else begin
        fill.release_valid <= 1'b0;
      end
    end
  end

  // Record ready that pops the single waiting record exactly as the next event closes
  // It is driven at the falling edge from the allocator's own close, because no earlier signal
  // predicts that cycle.
  bit rec_align = 0;
  int rec_overlaps;

  always @(negedge clk) begin
    if (rec_align) ev.ready = dut.u_alloc.eoe_fire && (dut.u_alloc.rec_count == 2'd1);
  end

  always @(posedge clk) begin
    if (rst_n && ev.valid && ev.ready && dut.u_alloc.eoe_fire && (dut.u_alloc.rec_count == 2'd1)) begin
      rec_overlaps++;
    end
  end

  // Lane and record monitors
  always @(posedge clk) begin
    if (!rst_n) begin
      cur = new();
      next_idx = 0;
      rel_q.delete();
    end else begin
      for (int l = 0; l < NumLayers; l++) begin
        if (lane.valid[l]) begin
          if (l >= NLanes) begin
            errors.error($sformatf("hit on unused lane %0d", l));
          end else begin
            if (int'(lane.hit[l].idx) != next_idx) begin
              errors.error($sformatf("lane %0d index %0d, expected %0d", l, lane.hit[l].idx, next_idx));
            end
            if ((cur.hits != 0) && ((lane.hbuf != cur.hbuf) || (lane.bank != cur.bank))) begin
              errors.error("hbuf or bank changed within an event");
            end
            cur.hbuf = lane.hbuf;
            cur.bank = lane.bank;
            cur.lanes[l].push_back(
                '{fields: {lane.hit[l].module_id, lane.hit[l].u, lane.hit[l].v, lane.hit[l].bend},
                idx: lane.hit[l].idx});
            cur.hits++;
            next_idx++;
          end
        end
      end
      if (lane.eoe) begin
        if ((cur.hits != 0) && ((lane.hbuf != cur.hbuf) || (lane.bank != cur.bank))) begin
          errors.error("end-of-event hbuf or bank differs from the hits");
        end
        cur.hbuf = lane.hbuf;
        cur.bank = lane.bank;
        cur.eoe_cycle = cycle;
        got_q.push_back(cur);
        rel_q.push_back('{b: lane.hbuf, at: cycle + longint'($urandom_range(3, 90))});
        cur = new();
        next_idx = 0;
      end
      if (ev.valid && ev.ready) rec_q.push_back(ev.rec);
    end
  end

  // Counter pulses
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NL; i++) begin
        cnt_bad_hit[i] += int'(stat.bad_hit[i]);
        cnt_bad_marker[i] += int'(stat.bad_marker[i]);
        cnt_stale[i] += int'(stat.stale_marker[i]);
      end
      cnt_wrong += int'(stat.wrong_layer);
      cnt_cap += int'(stat.hit_cap);
      cnt_timeout += int'(stat.marker_timeout);
      cnt_mismatch += int'(stat.tag_mismatch);
      cnt_jump += int'(stat.tag_jump);
      cnt_event_in += int'(stat.event_in);
      if (stat.event_in && (stat.event_in_bank != cfg.active_bank)) begin
        errors.error($sformatf("event_in_bank %0d with active bank %0d", stat.event_in_bank, cfg.active_bank));
      end
    end
  end

  // Late links that reach a marker of the open event before the trigger take part in its vote
  // Sampled at the falling edge, where the cycle's values are settled.
  logic [NL-1:0] stop_ready_q = '0;

  always @(negedge clk) begin
    logic [NL-1:0] stop_ready;
    for (int i = 0; i < NL; i++) begin
      otf_ingress_pkg::marker_word_t m;
      m = otf_ingress_pkg::marker_word_t'(dut.head[i].payload);
      stop_ready[i] = dut.ev_open && dut.head_valid[i] && dut.head[i].last && m.ok &&
          !otf_ingress_pkg::tag_older(m.tag, dut.expect_tag);
    end
    if (rst_n && watch_votes && dut.u_merge.u_align.trigger) begin
      voted_hint[got_q.size()] = (dut.u_merge.u_align.late_acc | dut.u_merge.u_align.late_now) & stop_ready_q;
    end
    stop_ready_q = rst_n ? stop_ready : '0;
  end

  `include "tb_ingress_model.svh"
  `include "tb_ingress_cases.svh"

endmodule
