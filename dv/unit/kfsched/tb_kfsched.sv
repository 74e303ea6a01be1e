// Kalman scheduler testbench

module tb_kfsched;
  import otf_pkg::*;

  localparam int unsigned Workers = 6;
  localparam int unsigned Entries = 256;
  localparam int unsigned Events = 4;
  localparam int unsigned Latency = 48;
  localparam int unsigned MaxBeats = 20000;
  localparam int unsigned MaxTracks = 4000;
  localparam int unsigned PhaseLoad = 2;
  localparam int unsigned PhaseStress = 3;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned BeatW = $bits(cand_beat_t);
  localparam int unsigned TrackW = $bits(track_t);

  // Lane and entry of a track depend on timing and are left out of the comparison
  localparam logic [TrackW-1:0] TimingMask = ~(TrackW'({WorkerIdW + EntryIdW{1'b1}}) << 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  otf_cfg_if cfg_if ();
  otf_cand_if cand_if ();
  otf_kf_if kf_if[Workers] ();
  otf_track_if track_if ();
  logic idle;

  otf_kfsched #(
      .NUM_WORKERS   (Workers),
      .NUM_ENTRIES   (Entries),
      .NUM_EVENTS    (Events),
      .WORKER_LATENCY(Latency)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_if),
      .cand (cand_if),
      .kf   (kf_if),
      .track(track_if),
      .idle (idle)
  );

  // Configuration banks with distinct seed covariances
  initial begin
    cfg_if.enable = 1'b1;
    cfg_if.active_bank = 1'b0;
    cfg_if.blk_layer = '0;
    cfg_if.bank[0] = '0;
    cfg_if.bank[1] = '0;
    cfg_if.bank[0].seed_cov = {27'h0100000, 27'h0200000, 27'h0400000, 27'h0800000, 27'h1000000};
    cfg_if.bank[1].seed_cov = {27'h0111111, 27'h0222222, 27'h0333333, 27'h0765432, 27'h1234567};
  end

  // Stub worker: fixed latency, child derived from the parent and the hit
  function automatic logic [31:0] mix(logic [31:0] x, logic [31:0] value);
    logic [63:0] product;
    product = 64'(x ^ value) * 64'h9E3779B1;
    return product[31:0] ^ (product[31:0] >> 15);
  endfunction

  function automatic kf_res_t stub_update(kf_req_t req);
    kf_res_t res;
    logic [31:0] x;
    logic [16:0] sum;
    x = 32'h12345678;
    x = mix(x, 32'(req.layer));
    x = mix(x, 32'(req.hit.r));
    x = mix(x, 32'(unsigned'(req.hit.phi)));
    x = mix(x, 32'(unsigned'(req.hit.z)));
    x = mix(x, 32'(req.state.par[2]));
    x = mix(x, 32'(req.state.par[0]));
    x = mix(x, 32'(req.state.par[1]));
    x = mix(x, 32'(req.state.chi2_rphi));
    x = mix(x, 32'(req.state.chi2_rz));
    res.tag = req.tag;
    res.dchi2_rphi = 16'(x & 32'hF);
    res.dchi2_rz = 16'((x >> 4) & 32'h7);
    if (((x >> 8) & 32'h3F) == 0) begin
      res.dchi2_rphi = 16'hFFF0;
      res.dchi2_rz   = 16'h0400;
    end
    res.state = req.state;
    res.state.par[2] = KfParW'(x >> 5);
    res.state.par[3] = req.state.par[3] + KfParW'(unsigned'(req.hit.phi));
    sum = 17'(req.state.chi2_rphi) + 17'(res.dchi2_rphi);
    res.state.chi2_rphi = sum[16] ? 16'hFFFF : sum[15:0];
    sum = 17'(req.state.chi2_rz) + 17'(res.dchi2_rz);
    res.state.chi2_rz = sum[16] ? 16'hFFFF : sum[15:0];
    res.state.sat = req.state.sat | (((x >> 14) & 32'hFF) == 0);
    return res;
  endfunction

  longint unsigned lane_updates[Workers];
  logic [Workers-1:0] req_valid_vec;

  for (genvar w = 0; w < Workers; w++) begin : g_worker
    logic [Latency-1:0] pipe_valid;
    kf_res_t pipe_res[Latency];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pipe_valid <= '0;
      end else begin
        pipe_valid <= {pipe_valid[Latency-2:0], kf_if[w].req_valid};
      end
      pipe_res[0] <= stub_update(kf_if[w].req);
      for (int unsigned s = 1; s < Latency; s++) pipe_res[s] <= pipe_res[s-1];
    end

    assign kf_if[w].res_valid = pipe_valid[Latency-1];
    assign req_valid_vec[w] = kf_if[w].req_valid;
    assign kf_if[w].res = pipe_res[Latency-1];

    always @(posedge clk) begin
      if (rst_n && kf_if[w].req_valid) lane_updates[w] = lane_updates[w] + 1;
    end
  end

  // Vectors
  int unsigned beat_phase[MaxBeats];
  int unsigned beat_event[MaxBeats];
  logic [BeatW-1:0] beat_word[MaxBeats];
  int unsigned num_beats = 0;
  logic [TrackW-1:0] expect_track[int unsigned][int unsigned];
  int unsigned expect_count[int unsigned];
  int unsigned got_count[int unsigned];
  int unsigned num_expected = 0;
  int unsigned num_got = 0;
  int unsigned slot_event[NumSlots];
  int unsigned load_cands = 0;

  task automatic read_vectors();
    int fd;
    int code;
    string line;
    int unsigned phase;
    int unsigned event_num;
    int unsigned cand;
    logic [BeatW-1:0] word;
    logic [TrackW-1:0] track;
    fd = $fopen("cands.vec", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cands.vec not found");
    while (!$feof(
        fd
    )) begin
      code = $fgets(line, fd);
      if (code <= 0 || line.len() < 3 || line[0] == "#") continue;
      code = $sscanf(line, "%d %d %h", phase, event_num, word);
      if (code != 3) $fatal(1, "TEST FAILED: bad line in cands.vec: %s", line);
      beat_phase[num_beats] = phase;
      beat_event[num_beats] = event_num;
      beat_word[num_beats]  = word;
      num_beats++;
    end
    $fclose(fd);
    fd = $fopen("expect.vec", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: expect.vec not found");
    while (!$feof(
        fd
    )) begin
      code = $fgets(line, fd);
      if (code <= 0 || line.len() < 3 || line[0] == "#") continue;
      code = $sscanf(line, "%d %d %h", event_num, cand, track);
      if (code != 3) $fatal(1, "TEST FAILED: bad line in expect.vec: %s", line);
      expect_track[event_num][cand] = track;
      if (!expect_count.exists(event_num)) expect_count[event_num] = 0;
      expect_count[event_num]++;
      num_expected++;
    end
    $fclose(fd);
    $display("tb_kfsched: %0d beats and %0d expected tracks read", num_beats, num_expected);
  endtask

  // Candidate source
  localparam int unsigned NumPhases = 4;
  localparam int unsigned EventPeriod = 240;
  localparam int unsigned FilterBudget = 600;

  int unsigned beat_index = 0;
  bit source_random = 1'b1;
  logic source_valid = 1'b0;
  longint unsigned admit_cycle[int unsigned][int unsigned];
  longint unsigned event_first_admit[int unsigned];
  longint unsigned event_last_admit[int unsigned];
  longint unsigned event_last_track[int unsigned];
  int unsigned event_phase[int unsigned];
  longint unsigned phase_start[NumPhases];
  longint unsigned phase_end[NumPhases];
  longint unsigned phase_cands[NumPhases];
  longint unsigned phase_beats[NumPhases];
  longint unsigned phase_stalls[NumPhases];
  longint unsigned phase_latency_sum[NumPhases];
  longint unsigned phase_latency_max[NumPhases];
  int unsigned phase_first_event[NumPhases];
  int unsigned phase_events[NumPhases];
  int unsigned min_free = Entries;
  longint unsigned full_cycles = 0;
  longint unsigned full_updates = 0;
  longint unsigned lane_repeats = 0;
  logic commit_seen_q = 1'b0;
  logic [2:0] commit_lane_q = '0;
  int unsigned current_phase = 0;

  assign cand_if.valid = source_valid;
  assign cand_if.beat  = cand_beat_t'(beat_word[beat_index]);

  function automatic bit event_done(int unsigned event_num);
    return got_count.exists(event_num) && (got_count[event_num] == expect_count[event_num]);
  endfunction

  function automatic bit all_done_before(int unsigned event_num);
    for (int unsigned e = 0; e < event_num; e++) begin
      if (!event_done(e)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic longint unsigned total_updates();
    longint unsigned sum = 0;
    for (int unsigned w = 0; w < Workers; w++) sum += lane_updates[w];
    return sum;
  endfunction

  // A new phase starts on an empty scheduler, load events start every EventPeriod cycles
  function automatic bit header_allowed(int unsigned index);
    int unsigned event_num;
    int unsigned phase;
    event_num = beat_event[index];
    phase = beat_phase[index];
    if (event_num >= NumSlots && !event_done(event_num - NumSlots)) return 1'b0;
    if (phase != current_phase) return all_done_before(event_num);
    if (phase == PhaseLoad && !event_first_admit.exists(event_num)) begin
      return cycle >= phase_start[phase] + longint'(EventPeriod) * (event_num - phase_first_event[phase]);
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && cand_if.valid && !cand_if.ready) phase_stalls[current_phase]++;
    if (rst_n && cand_if.valid && cand_if.ready) begin
      cand_beat_t  beat;
      int unsigned event_num;
      int unsigned phase;
      beat = cand_beat_t'(beat_word[beat_index]);
      event_num = beat_event[beat_index];
      phase = beat_phase[beat_index];
      if (beat.header) begin
        if (phase != current_phase || (phase == 0 && phase_start[0] == 0)) begin
          current_phase = phase;
          phase_start[phase] = cycle;
          phase_first_event[phase] = event_num;
          $display("tb_kfsched: phase %0d starts at cycle %0d", phase, cycle);
        end
        if (!event_first_admit.exists(event_num)) begin
          event_first_admit[event_num] = cycle;
          event_phase[event_num] = phase;
          phase_events[phase]++;
        end
        event_last_admit[event_num] = cycle;
        slot_event[beat.hdr.slot] = event_num;
        admit_cycle[event_num][beat.hdr.cand] = cycle;
      end
      phase_beats[phase]++;
      beat_index <= beat_index + 1;
    end
    if (rst_n && u_dut.u_admit.commit_valid && commit_seen_q && (u_dut.u_admit.commit_lane == commit_lane_q)) begin
      lane_repeats++;
    end
    commit_seen_q <= rst_n && u_dut.u_admit.commit_valid;
    commit_lane_q <= 3'(u_dut.u_admit.commit_lane);
    if (rst_n && (u_dut.u_admit.avail_q < min_free)) min_free = u_dut.u_admit.avail_q;
    if (rst_n && (u_dut.u_admit.avail_q < 16)) begin
      full_cycles++;
      full_updates += longint'($countones(req_valid_vec));
    end
  end

  // Present the next beat
  always @(negedge clk) begin
    if (!rst_n || beat_index >= num_beats) begin
      source_valid = 1'b0;
    end else begin
      bit allowed;
      cand_beat_t beat;
      beat = cand_beat_t'(beat_word[beat_index]);
      allowed = !beat.header || header_allowed(beat_index);
      if (source_valid && !cand_if.ready) allowed = 1'b1;
      source_random = (beat_phase[beat_index] < PhaseLoad);
      source_valid  = allowed && (source_valid || !source_random || ($urandom_range(99) < 70));
    end
  end

  // Track sink with backpressure in the first phases
  always @(negedge clk) begin
    track_if.ready = !rst_n ? 1'b0 : (!source_random || ($urandom_range(99) < 80));
  end

  always @(posedge clk) begin
    if (rst_n && track_if.valid && track_if.ready) begin
      int unsigned event_num;
      int unsigned phase;
      longint unsigned latency;
      track_t got;
      got = track_if.trk;
      event_num = slot_event[got.slot];
      if (!expect_track.exists(event_num) || !expect_track[event_num].exists(32'(got.cand))) begin
        $fatal(1, "TEST FAILED: unexpected track slot %0d cand %0d", got.slot, got.cand);
      end
      if (((expect_track[event_num][32'(got.cand)] ^ TrackW'(got)) & TimingMask) != '0) begin
        track_t want;
        want = track_t'(expect_track[event_num][32'(got.cand)]);
        $display("  got  mask %b hits %p dchi2 %p chi2 %0d/%0d sat %0d", got.layer_mask, got.hit_idx, got.dchi2,
                 got.state.chi2_rphi, got.state.chi2_rz, got.state.sat);
        $display("  want mask %b hits %p dchi2 %p chi2 %0d/%0d sat %0d", want.layer_mask, want.hit_idx, want.dchi2,
                 want.state.chi2_rphi, want.state.chi2_rz, want.state.sat);
        $fatal(1, "TEST FAILED: track of event %0d cand %0d differs", event_num, got.cand);
      end
      expect_track[event_num].delete(32'(got.cand));
      if (!got_count.exists(event_num)) got_count[event_num] = 0;
      got_count[event_num]++;
      num_got++;
      phase   = event_phase[event_num];
      latency = cycle - admit_cycle[event_num][32'(got.cand)];
      phase_cands[phase]++;
      phase_latency_sum[phase] += latency;
      if (latency > phase_latency_max[phase]) phase_latency_max[phase] = latency;
      phase_end[phase] = cycle;
      event_last_track[event_num] = cycle;
      if (num_got % 500 == 0) $display("tb_kfsched: %0d tracks checked at cycle %0d", num_got, cycle);
    end
  end

  // Report the load figures of one phase
  function automatic longint unsigned drain_max(int unsigned phase);
    longint unsigned most = 0;
    foreach (event_last_track[e]) begin
      if (event_phase[e] == phase && event_last_track[e] - event_last_admit[e] > most) begin
        most = event_last_track[e] - event_last_admit[e];
      end
    end
    return most;
  endfunction

  task automatic report_phase(int unsigned phase, string name, longint unsigned updates);
    longint unsigned cycles;
    cycles = phase_end[phase] - phase_start[phase];
    $display("tb_kfsched: %s: %0d candidates of %0d events in %0d cycles, %0d beats, %0d cycles held off", name,
             phase_cands[phase], phase_events[phase], cycles, phase_beats[phase], phase_stalls[phase]);
    $display("tb_kfsched: %s: %0d updates, %0.2f per candidate, %0.3f per cycle (%0.1f%% of %0d workers)", name,
             updates, real'(updates) / real'(phase_cands[phase]), real'(updates) / real'(cycles),
             100.0 * real'(updates) / real'(cycles * Workers), Workers);
    $display(
        "tb_kfsched: %s: %0.2f cycles per candidate, latency mean %0.1f max %0d, last candidate to last track max %0d",
        name, real'(cycles) / real'(phase_cands[phase]), real'(phase_latency_sum[phase]) / real'(phase_cands[phase]),
        phase_latency_max[phase], drain_max(phase));
  endtask

  task automatic clear_stats();
    current_phase = 0;
    for (int unsigned w = 0; w < Workers; w++) lane_updates[w] = 0;
    for (int unsigned p = 0; p < NumPhases; p++) begin
      phase_start[p] = 0;
      phase_end[p] = 0;
      phase_cands[p] = 0;
      phase_beats[p] = 0;
      phase_stalls[p] = 0;
      phase_latency_sum[p] = 0;
      phase_latency_max[p] = 0;
      phase_events[p] = 0;
    end
  endtask

  // Run
  initial begin
    longint unsigned updates_mark;
    longint unsigned load_updates;
    longint unsigned stress_updates;
    clear_stats();
    read_vectors();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_kfsched: reset released, candidates sent until a reset in mid-run");

    // Reset while candidates are in the filter, then start again from the first beat
    repeat (45) @(negedge clk);
    if (num_got != 0 || beat_index == 0) $fatal(1, "TEST FAILED: no candidate in flight at the reset");
    $display("tb_kfsched: reset at cycle %0d with %0d beats taken", cycle, beat_index);
    rst_n = 1'b0;
    repeat (6) begin
      @(negedge clk);
      if (cand_if.ready || track_if.valid) $fatal(1, "TEST FAILED: handshake enabled during reset");
    end
    beat_index = 0;
    event_first_admit.delete();
    event_last_admit.delete();
    admit_cycle.delete();
    event_phase.delete();
    clear_stats();
    rst_n = 1'b1;
    $display("tb_kfsched: reset released at cycle %0d, first beat presented at once", cycle);
    while (current_phase != PhaseLoad && cycle < Watchdog) @(posedge clk);
    updates_mark = total_updates();
    while (current_phase != PhaseStress && cycle < Watchdog) @(posedge clk);
    load_updates = total_updates() - updates_mark;
    updates_mark = total_updates();
    while (num_got < num_expected && cycle < Watchdog) @(posedge clk);
    stress_updates = total_updates() - updates_mark;
    if (num_got != num_expected) begin
      $fatal(1, "TEST FAILED: %0d of %0d tracks after %0d cycles", num_got, num_expected, cycle);
    end
    repeat (20) @(posedge clk);
    if (!idle) $fatal(1, "TEST FAILED: scheduler not idle after the last track");
    $display("tb_kfsched: all %0d tracks match the model", num_got);
    report_phase(PhaseLoad, "load", load_updates);
    report_phase(PhaseStress, "stress", stress_updates);
    if (phase_stalls[PhaseLoad] != 0) begin
      $fatal(1, "TEST FAILED: the scan was held off %0d cycles at one event every %0d cycles", phase_stalls[PhaseLoad],
             EventPeriod);
    end
    if (drain_max(PhaseLoad) > FilterBudget) begin
      $fatal(1, "TEST FAILED: last track %0d cycles after the last candidate of its event, budget %0d", drain_max(
             PhaseLoad), FilterBudget);
    end
    $display("tb_kfsched: fewest free entries %0d of %0d", min_free, Entries);
    $display("tb_kfsched: %0d commits to the lane of the commit in the previous cycle", lane_repeats);
    $display(
        "tb_kfsched: with fewer than 16 entries free: %0d cycles, %0.3f updates per cycle (%0.1f%% of %0d workers)",
        full_cycles, real'(full_updates) / real'(full_cycles),
        100.0 * real'(full_updates) / real'(full_cycles * Workers), Workers);
    for (int unsigned w = 0; w < Workers; w++) begin
      $display("tb_kfsched: worker %0d made %0d updates", w, lane_updates[w]);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
