// Kalman scheduler testbench

module tb_kfsched;
  import otf_pkg::*;

  localparam int unsigned Workers = 6;
  localparam int unsigned Entries = 256;
  localparam int unsigned Events = 4;
  localparam int unsigned Latency = 40;
  localparam int unsigned MaxBeats = 20000;
  localparam int unsigned MaxTracks = 4000;
  localparam int unsigned PhaseLoad = 2;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned BeatW = $bits(cand_beat_t);
  localparam int unsigned TrackW = $bits(track_t);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  otf_cfg_if cfg_if ();
  otf_cand_if cand_if ();
  otf_kf_if kf_if[Workers] ();
  otf_track_if track_if ();
  otf_pkg::stat_t stat;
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
      .stat (stat),
      .idle (idle)
  );

  // Configuration banks with distinct seed covariances
  initial begin
    cfg_if.enable = 1'b1;
    cfg_if.active_bank = 1'b0;
    cfg_if.blk_layer = '0;
    cfg_if.bank[0] = '0;
    cfg_if.bank[1] = '0;
    cfg_if.bank[0].seed_cov[0] = KfCovW'(32'h1234);
    cfg_if.bank[1].seed_cov[0] = KfCovW'(32'h5678);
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
      res.dchi2_rz = 16'h0400;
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
    while (!$feof(fd)) begin
      code = $fgets(line, fd);
      if (code <= 0 || line.len() < 3 || line[0] == "#") continue;
      code = $sscanf(line, "%d %d %h", phase, event_num, word);
      if (code != 3) $fatal(1, "TEST FAILED: bad line in cands.vec: %s", line);
      beat_phase[num_beats] = phase;
      beat_event[num_beats] = event_num;
      beat_word[num_beats] = word;
      num_beats++;
    end
    $fclose(fd);
    fd = $fopen("expect.vec", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: expect.vec not found");
    while (!$feof(fd)) begin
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
  int unsigned beat_index = 0;
  bit source_random = 1'b1;
  logic source_valid = 1'b0;
  longint unsigned load_start = 0;
  longint unsigned load_end = 0;
  longint unsigned load_updates_start = 0;
  longint unsigned admit_cycle[int unsigned][int unsigned];
  longint unsigned latency_max = 0;
  longint unsigned latency_sum = 0;

  assign cand_if.valid = source_valid;
  assign cand_if.beat = cand_beat_t'(beat_word[beat_index]);

  function automatic bit event_open(int unsigned event_num);
    if (event_num < NumSlots) return 1'b1;
    return got_count.exists(event_num - NumSlots) &&
        (got_count[event_num-NumSlots] == expect_count[event_num-NumSlots]);
  endfunction

  function automatic bit all_done_before(int unsigned event_num);
    for (int unsigned e = 0; e < event_num; e++) begin
      if (!got_count.exists(e) || got_count[e] != expect_count[e]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic longint unsigned total_updates();
    longint unsigned sum = 0;
    for (int unsigned w = 0; w < Workers; w++) sum += lane_updates[w];
    return sum;
  endfunction

  always @(posedge clk) begin
    if (rst_n && cand_if.valid && cand_if.ready) begin
      cand_beat_t beat;
      beat = cand_beat_t'(beat_word[beat_index]);
      if (beat.header) begin
        slot_event[beat.hdr.slot] = beat_event[beat_index];
        admit_cycle[beat_event[beat_index]][beat.hdr.cand] = cycle;
        if (beat_phase[beat_index] == PhaseLoad && load_start == 0) begin
          load_start = cycle;
          load_updates_start = total_updates();
        end
      end
      beat_index <= beat_index + 1;
    end
  end

  // Present the next beat, holding each new event until its slot is free
  always @(negedge clk) begin
    if (!rst_n || beat_index >= num_beats) begin
      source_valid = 1'b0;
    end else begin
      bit allowed;
      cand_beat_t beat;
      beat = cand_beat_t'(beat_word[beat_index]);
      allowed = 1'b1;
      if (beat.header && !event_open(beat_event[beat_index])) allowed = 1'b0;
      if (beat.header && beat_phase[beat_index] == PhaseLoad && load_start == 0 &&
          !all_done_before(beat_event[beat_index])) allowed = 1'b0;
      if (source_valid && !cand_if.ready) allowed = 1'b1;
      source_random = (beat_phase[beat_index] != PhaseLoad);
      source_valid = allowed && (source_valid || !source_random || ($urandom_range(99) < 70));
    end
  end

  // Track sink with backpressure outside the load phase
  always @(negedge clk) begin
    track_if.ready = !rst_n ? 1'b0 : (!source_random || ($urandom_range(99) < 80));
  end

  always @(posedge clk) begin
    if (rst_n && track_if.valid && track_if.ready) begin
      int unsigned event_num;
      track_t got;
      got = track_if.trk;
      event_num = slot_event[got.slot];
      if (!expect_track.exists(event_num) || !expect_track[event_num].exists(32'(got.cand))) begin
        $fatal(1, "TEST FAILED: unexpected track slot %0d cand %0d", got.slot, got.cand);
      end
      if (expect_track[event_num][32'(got.cand)] !== TrackW'(got)) begin
        track_t want;
        want = track_t'(expect_track[event_num][32'(got.cand)]);
        $display("  got  mask %b hits %p dchi2 %p chi2 %0d/%0d sat %0d", got.layer_mask, got.hit_idx,
                 got.dchi2, got.state.chi2_rphi, got.state.chi2_rz, got.state.sat);
        $display("  want mask %b hits %p dchi2 %p chi2 %0d/%0d sat %0d", want.layer_mask, want.hit_idx,
                 want.dchi2, want.state.chi2_rphi, want.state.chi2_rz, want.state.sat);
        $fatal(1, "TEST FAILED: track of event %0d cand %0d differs", event_num, got.cand);
      end
      expect_track[event_num].delete(32'(got.cand));
      if (!got_count.exists(event_num)) got_count[event_num] = 0;
      got_count[event_num]++;
      num_got++;
      begin
        longint unsigned latency;
        latency = cycle - admit_cycle[event_num][32'(got.cand)];
        if (load_start != 0 && latency > latency_max) latency_max = latency;
        if (load_start != 0) begin
          latency_sum += latency;
          load_cands++;
        end
      end
      if (num_got % 500 == 0) $display("tb_kfsched: %0d tracks checked at cycle %0d", num_got, cycle);
      if (num_got == num_expected) load_end = cycle;
    end
  end

  // Run
  initial begin
    for (int unsigned w = 0; w < Workers; w++) lane_updates[w] = 0;
    read_vectors();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_kfsched: reset released, directed and random candidates with backpressure");
    while (num_got < num_expected && cycle < Watchdog) @(posedge clk);
    if (num_got != num_expected) begin
      $fatal(1, "TEST FAILED: %0d of %0d tracks after %0d cycles", num_got, num_expected, cycle);
    end
    repeat (20) @(posedge clk);
    if (!idle) $fatal(1, "TEST FAILED: scheduler not idle after the last track");
    begin
      longint unsigned cycles;
      longint unsigned updates;
      cycles = load_end - load_start;
      updates = total_updates() - load_updates_start;
      $display("tb_kfsched: load phase %0d candidates in %0d cycles", load_cands, cycles);
      $display("tb_kfsched: updates %0d, %0.3f per cycle over %0d workers (%0.1f%% busy)", updates,
               real'(updates) / real'(cycles), Workers, 100.0 * real'(updates) / real'(cycles * Workers));
      $display("tb_kfsched: %0.2f cycles per candidate, %0.1f cycles per 100-candidate event (budget 240)",
               real'(cycles) / real'(load_cands), 100.0 * real'(cycles) / real'(load_cands));
      $display("tb_kfsched: %0.2f updates per candidate, latency mean %0.1f max %0d cycles",
               real'(updates) / real'(load_cands), real'(latency_sum) / real'(load_cands), latency_max);
      for (int unsigned w = 0; w < Workers; w++) begin
        $display("tb_kfsched: worker %0d made %0d updates", w, lane_updates[w]);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
