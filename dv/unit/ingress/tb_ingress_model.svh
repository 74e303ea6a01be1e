// Ingress reference from the accepted link streams

typedef enum {
  RefRun,
  RefResync,
  RefCatchup,
  RefOff
} ref_mode_e;

function automatic bit ref_marker_ok(logic [LinkW-1:0] data);
  marker_beat_t m;
  m = marker_beat_t'(data);
  return (m.btype == BeatMarker) && (m.tag_n == ~m.tag) && (m.rsvd == '0);
endfunction

function automatic logic [TagW-1:0] ref_tag(logic [LinkW-1:0] data);
  marker_beat_t m;
  m = marker_beat_t'(data);
  return m.tag;
endfunction

function automatic bit ref_older(logic [TagW-1:0] tag, logic [TagW-1:0] ref_value);
  logic [TagW-1:0] d;
  d = tag - ref_value;
  return d >= 8'd128;
endfunction

function automatic bit ref_newer(logic [TagW-1:0] tag, logic [TagW-1:0] ref_value);
  logic [TagW-1:0] d;
  d = tag - ref_value;
  return (d >= 8'd1) && (d <= 8'd127);
endfunction

// Events of one segment, from start-up to the last complete event
function automatic void ref_run(logic bank);
  int pos[NL];
  ref_mode_e m[NL];
  logic [NL-1:0] en;
  logic [TagW-1:0] x;
  logic [TagW-1:0] first_tag[NL];
  bit first_ok[NL];
  bit found;
  logic [TagW-1:0] newest;
  bit resync_carry;
  bit loss[NL];
  int ord;

  en = start_mask;
  exp_q.delete();
  exp_wrong = 0;
  exp_cap = 0;
  exp_timeout = 0;
  exp_mismatch = 0;
  exp_jump = 0;
  for (int i = 0; i < NL; i++) begin
    exp_bad_hit[i] = 0;
    exp_bad_marker[i] = 0;
    exp_stale[i] = 0;
    pos[i] = 0;
    m[i] = RefOff;
    loss[i] = 0;
  end

  // Start-up: discard through the first marker
  for (int i = 0; i < NL; i++) begin
    first_ok[i] = 0;
    if (!en[i]) continue;
    found = 0;
    while (pos[i] < seg[i].size()) begin
      sbeat_t b;
      b = seg[i][pos[i]];
      pos[i]++;
      if (b.last) begin
        found = 1;
        first_ok[i] = ref_marker_ok(b.data);
        first_tag[i] = ref_tag(b.data);
        if (!first_ok[i]) exp_bad_marker[i]++;
        break;
      end
    end
    if (!found) begin
      errors.error($sformatf("reference: link %0d has no first marker", i));
      return;
    end
  end

  found = 0;
  for (int i = 0; i < NL; i++) begin
    if (en[i] && first_ok[i] && (!found || ref_newer(first_tag[i], newest))) begin
      newest = first_tag[i];
      found = 1;
    end
  end
  if (!found) begin
    errors.error("reference: no well-formed first marker");
    return;
  end
  x = newest + 1'b1;
  for (int i = 0; i < NL; i++) begin
    if (en[i]) m[i] = (first_ok[i] && (first_tag[i] == newest)) ? RefRun : RefCatchup;
  end

  resync_carry = 0;
  ord = 0;
  forever begin
    exp_event e;
    logic [EvFlagW-1:0] flags;
    logic [NL-1:0] late;
    logic [NL-1:0] drained;
    logic [NL-1:0] voted;
    logic [NL-1:0] parked;
    field_t hits[NL][$];
    int votes[NL];
    int best;
    logic [TagW-1:0] major;
    bit any_open;
    bit older_any;

    flags = '0;
    if (resync_carry) flags[FlagLinkResync] = 1'b1;

    // Links leaving the set are disabled, the case leaves them only with an empty FIFO
    if (leave_hint.exists(ord)) begin
      for (int i = 0; i < NL; i++) begin
        if (leave_hint[ord][i] && en[i]) begin
          en[i] = 1'b0;
          m[i] = RefOff;
          loss[i] = 0;
        end
      end
    end

    // Links joining the set catch up
    if (join_hint.exists(ord)) begin
      for (int i = 0; i < NL; i++) begin
        if (join_hint[ord][i] && !en[i]) begin
          en[i] = 1'b1;
          m[i] = RefCatchup;
          loss[i] = 0;
        end
      end
    end

    // Flushes run ahead of the event
    for (int i = 0; i < NL; i++) begin
      if (!en[i] || !((m[i] == RefResync) || (m[i] == RefCatchup))) continue;
      while (pos[i] < seg[i].size()) begin
        sbeat_t b;
        b = seg[i][pos[i]];
        if (b.loss) loss[i] = 1'b1;
        if (!b.last) begin
          pos[i]++;
          continue;
        end
        if (!ref_marker_ok(b.data)) begin
          pos[i]++;
          if (m[i] == RefResync) begin
            exp_bad_marker[i]++;
            flags[FlagBadMarker] = 1'b1;
          end
          continue;
        end
        if (ref_older(ref_tag(b.data), x)) begin
          pos[i]++;
          if (m[i] == RefResync) exp_stale[i]++;
          if ((m[i] == RefCatchup) && (ref_tag(b.data) == x - 1'b1)) begin
            m[i] = RefRun;
            break;
          end
          continue;
        end
        m[i] = RefRun;
        break;
      end
    end

    // An event opens on a beat of a link in normal operation
    any_open = 0;
    for (int i = 0; i < NL; i++) begin
      if (en[i] && (m[i] == RefRun) && (pos[i] < seg[i].size())) any_open = 1;
    end
    if (!any_open) break;

    late = late_hint.exists(ord) ? late_hint[ord] : '0;
    drained = drained_hint.exists(ord) ? drained_hint[ord] : '0;
    voted = voted_hint.exists(ord) ? voted_hint[ord] : '0;

    // Hits up to each link's marker, none from a late link unless the case drained it first
    parked = '0;
    for (int i = 0; i < NL; i++) begin
      if (!en[i]) continue;

      // A late link that reaches its marker before the close flushes up to it and votes
      if (late[i] && voted[i]) begin
        while ((pos[i] < seg[i].size()) &&
               !(seg[i][pos[i]].last && ref_marker_ok(seg[i][pos[i]].data) && !ref_older(ref_tag(seg[i][pos[i]].data), x))) begin
          sbeat_t b;
          b = seg[i][pos[i]];
          pos[i]++;
          if (b.loss) loss[i] = 1'b1;
          if (b.last && !ref_marker_ok(b.data)) begin
            exp_bad_marker[i]++;
            flags[FlagBadMarker] = 1'b1;
          end else if (b.last) begin
            exp_stale[i]++;
          end
        end
        if (pos[i] >= seg[i].size()) return;
        parked[i] = 1'b1;
        if (seg[i][pos[i]].loss) loss[i] = 1'b1;
        continue;
      end
      if (late[i] && !drained[i]) begin
        if ((pos[i] < seg[i].size()) ? seg[i][pos[i]].loss : lossflag[i]) loss[i] = 1'b1;
        continue;
      end
      if (m[i] != RefRun) begin
        return;
      end
      while ((pos[i] < seg[i].size()) && !seg[i][pos[i]].last) begin
        sbeat_t b;
        hit_beat_t h;
        b = seg[i][pos[i]];
        h = hit_beat_t'(b.data);
        pos[i]++;
        if (b.loss) loss[i] = 1'b1;
        if (h.btype != BeatHit) begin
          exp_bad_hit[i]++;
          flags[FlagBadHit] = 1'b1;
        end else if (blk[h.module_id[11:8]] != LayerW'(i / 2)) begin
          exp_wrong++;
          flags[FlagWrongLayer] = 1'b1;
        end else begin
          hits[i].push_back({h.module_id, h.u, h.v, h.bend});
        end
      end

      // A late link has an empty FIFO, so a mark on the next beat it writes was already pending
      if (late[i]) begin
        if ((pos[i] < seg[i].size()) ? seg[i][pos[i]].loss : lossflag[i]) loss[i] = 1'b1;
        continue;
      end
      if (pos[i] >= seg[i].size()) return;
      parked[i] = 1'b1;
      if (seg[i][pos[i]].loss) loss[i] = 1'b1;
    end

    // A link stays in the loss state until its marker matches the event tag
    for (int i = 0; i < NL; i++) begin
      if (loss[i]) flags[FlagLinkFull] = 1'b1;
    end

    // Vote among well-formed markers
    best = -1;
    for (int i = 0; i < NL; i++) begin
      votes[i] = 0;
      if (!parked[i] || !ref_marker_ok(seg[i][pos[i]].data)) continue;
      for (int j = 0; j < NL; j++) begin
        if (parked[j] && ref_marker_ok(seg[j][pos[j]].data) &&
            (ref_tag(seg[j][pos[j]].data) == ref_tag(seg[i][pos[i]].data)))
          votes[i]++;
      end
    end
    for (int i = 0; i < NL; i++) begin
      if (votes[i] == 0) continue;
      if (best < 0) best = i;
      else if (votes[i] > votes[best]) best = i;
      else if ((votes[i] == votes[best]) && (ref_tag(seg[i][pos[i]].data) == x) &&
               (ref_tag(seg[best][pos[best]].data) != x))
        best = i;
    end
    major = (best < 0) ? x : ref_tag(seg[best][pos[best]].data);

    older_any = 0;
    for (int i = 0; i < NL; i++) begin
      sbeat_t b;
      if (!parked[i]) continue;
      b = seg[i][pos[i]];
      if (!ref_marker_ok(b.data)) begin
        pos[i]++;
        exp_bad_marker[i]++;
        flags[FlagBadMarker] = 1'b1;
      end else if (ref_tag(b.data) == major) begin
        pos[i]++;
        loss[i] = 0;
      end else if (ref_older(ref_tag(b.data), major)) begin
        pos[i]++;
        exp_stale[i]++;
        flags[FlagTagMismatch] = 1'b1;
        m[i] = RefResync;
        older_any = 1;
      end else begin
        flags[FlagTagMismatch] = 1'b1;
      end
    end
    if (major != x) flags[FlagTagJump] = 1'b1;
    if (late != '0) begin
      flags[FlagMarkerTimeout] = 1'b1;
      for (int i = 0; i < NL; i++) if (late[i] && !voted[i]) m[i] = RefResync;
    end
    resync_carry = (late != '0) || older_any;
    x = major + 1'b1;

    // Zipper per lane
    e = new();
    e.tag = major;
    e.late = late;
    e.bank = bank;
    e.total_hits = 0;
    for (int l = 0; l < NLanes; l++) begin
      int a;
      int b;
      a = 0;
      b = 0;
      while ((a < hits[2*l].size()) || (b < hits[2*l+1].size())) begin
        if (a < hits[2*l].size()) e.lanes[l].push_back(hits[2*l][a++]);
        if (b < hits[2*l+1].size()) e.lanes[l].push_back(hits[2*l+1][b++]);
      end
      e.total_hits += e.lanes[l].size();
    end
    e.hit_count = (e.total_hits > MaxHits) ? MaxHits : e.total_hits;
    if (e.total_hits > MaxHits) flags[FlagHitCap] = 1'b1;
    e.flags = flags;
    if (flags[FlagHitCap]) exp_cap++;
    if (flags[FlagMarkerTimeout]) exp_timeout++;
    if (flags[FlagTagMismatch]) exp_mismatch++;
    if (flags[FlagTagJump]) exp_jump++;
    exp_q.push_back(e);
    ord++;
  end
endfunction

// Compare the events seen with the reference
task automatic check_segment(logic bank);
  int n;
  ref_run(bank);
  n = exp_q.size();
  if ((got_q.size() < n) || (rec_q.size() < n)) begin
    errors.error(
        $sformatf(
        "%s: %0d events expected, %0d lane events and %0d records seen", case_name, n, got_q.size(), rec_q.size()));
    n = (got_q.size() < rec_q.size()) ? got_q.size() : rec_q.size();
  end else if ((got_q.size() > n) || (rec_q.size() > n)) begin
    errors.error(
        $sformatf(
        "%s: %0d events expected, %0d lane events and %0d records seen", case_name, n, got_q.size(), rec_q.size()));
  end
  for (int k = 0; k < n; k++) begin
    exp_event e;
    got_event g;
    event_rec_t r;
    e = exp_q[k];
    g = got_q[k];
    r = rec_q[k];
    $display("  event %3d flags %4h late %3h hits %4d", r.tag, r.flags, r.late_links, r.hit_count);
    if ((r.tag != e.tag) || (r.flags != e.flags) || (r.late_links != NumLinks'(e.late)) ||
        (int'(r.hit_count) != e.hit_count) || (r.bank != e.bank) ||
        (r.hbuf != 1'(epoch_events + k))) begin
      errors.error($sformatf(
                   "%s: event %0d record tag %0d flags %h late %h hits %0d bank %0d hbuf %0d",
                   case_name,
                   k,
                   r.tag,
                   r.flags,
                   r.late_links,
                   r.hit_count,
                   r.bank,
                   r.hbuf
                   ));
      $display("       expected tag %0d flags %h late %h hits %0d bank %0d hbuf %0d", e.tag, e.flags,
               e.late, e.hit_count, e.bank, 1'(epoch_events + k));
    end
    if ((g.hbuf != r.hbuf) || (g.hits != int'(r.hit_count)) || ((g.hits != 0) && (g.bank != r.bank))) begin
      errors.error($sformatf(
                   "%s: event %0d lanes carry %0d hits in buffer %0d, record %0d in %0d",
                   case_name,
                   k,
                   g.hits,
                   g.hbuf,
                   r.hit_count,
                   r.hbuf
                   ));
    end
    for (int l = 0; l < NLanes; l++) begin
      bit prefix;
      prefix = (e.total_hits > MaxHits);
      if ((!prefix && (g.lanes[l].size() != e.lanes[l].size())) ||
          (prefix && (g.lanes[l].size() > e.lanes[l].size()))) begin
        errors.error(
            $sformatf(
            "%s: event %0d lane %0d has %0d hits, expected %0d", case_name, k, l, g.lanes[l].size(), e.lanes[l].size()
            ));
        continue;
      end
      for (int h = 0; h < g.lanes[l].size(); h++) begin
        if (g.lanes[l][h].fields != e.lanes[l][h]) begin
          errors.error($sformatf(
                       "%s: event %0d lane %0d hit %0d is %h, expected %h",
                       case_name,
                       k,
                       l,
                       h,
                       g.lanes[l][h].fields,
                       e.lanes[l][h]
                       ));
          break;
        end
      end
    end
  end
  epoch_events += exp_q.size();

  // Counters
  if (check_counts) begin
    for (int i = 0; i < NL; i++) begin
      if ((cnt_bad_hit[i] != exp_bad_hit[i]) || (cnt_bad_marker[i] != exp_bad_marker[i]) ||
          (cnt_stale[i] != exp_stale[i])) begin
        errors.error($sformatf(
                     "%s: link %0d counts bad hit %0d bad marker %0d stale %0d, expected %0d %0d %0d",
                     case_name,
                     i,
                     cnt_bad_hit[i],
                     cnt_bad_marker[i],
                     cnt_stale[i],
                     exp_bad_hit[i],
                     exp_bad_marker[i],
                     exp_stale[i]
                     ));
      end
    end
    if ((cnt_wrong != exp_wrong) || (cnt_cap != exp_cap) || (cnt_timeout != exp_timeout) ||
        (cnt_mismatch != exp_mismatch) || (cnt_jump != exp_jump) || (cnt_event_in != exp_q.size())) begin
      errors.error($sformatf(
                   "%s: counts wrong layer %0d cap %0d timeout %0d mismatch %0d jump %0d in %0d",
                   case_name,
                   cnt_wrong,
                   cnt_cap,
                   cnt_timeout,
                   cnt_mismatch,
                   cnt_jump,
                   cnt_event_in
                   ));
      $display("       expected %0d %0d %0d %0d %0d %0d", exp_wrong, exp_cap, exp_timeout,
               exp_mismatch, exp_jump, exp_q.size());
    end
  end
  $display("  %0d events checked", exp_q.size());
endtask
