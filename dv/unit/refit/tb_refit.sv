// Refit stage testbench

module tb_refit #(
    parameter bit FIT_D0 = 1'b1
);
  import otf_pkg::*;
  import otf_refit_pkg::*;
  import otf_tb_verdict_pkg::*;

  localparam int unsigned MaxTracks = 2000;
  localparam int unsigned MaxOps = 4000;
  localparam int unsigned HoldOffPercent = 25;
  localparam int unsigned Watchdog = 100000;
  localparam int unsigned MaxReport = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  // Leave room between the edges for the ready probe
  always #4 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  otf_cfg_if cfg_if ();
  otf_track_if in_if ();
  otf_track_if out_if ();
  otf_refit_if cmd_if ();
  logic  idle;
  stat_t stat;

  otf_refit #(
      .FIT_D0(FIT_D0)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg_if),
      .track_in (in_if),
      .track_out(out_if),
      .refit    (cmd_if),
      .stat     (stat),
      .idle     (idle)
  );

  // Check the refit counter pulse against the commands
  stat_t stat_expected;

  always_comb begin
    stat_expected = '0;
    stat_expected.refit = cmd_if.valid && cmd_if.cmd.refit;
  end

  a_stat :
  assert property (@(posedge clk) disable iff (!rst_n) stat == stat_expected);

  // Vectors
  bank_cfg_t banks[2];
  track_t tracks[MaxTracks];
  logic exp_refit[MaxTracks];
  logic [LayerW-1:0] exp_drop[MaxTracks];
  string labels[MaxTracks];
  byte op_kind[MaxOps];
  int unsigned op_arg[MaxOps];
  int unsigned op_track[MaxOps];
  int unsigned num_tracks;
  int unsigned num_ops;
  string dir;

  // Scoreboard, with the tracks owed a command by lane and entry
  int unsigned owed_idx[int unsigned];
  longint unsigned owed_cycle[int unsigned];
  int unsigned forward_idx[$];
  ErrorLog errors = new("tb_refit", MaxReport);
  int unsigned commands = 0;
  int unsigned refits = 0;
  int unsigned forwarded = 0;
  int unsigned passing_stalls = 0;
  int unsigned failing_stalls = 0;
  int unsigned output_holds = 0;
  int unsigned max_held = 0;
  int unsigned passing_held_full = 0;
  int unsigned probes = 0;
  int unsigned probes_full = 0;
  longint unsigned refit_latency_min = '1;
  longint unsigned refit_latency_max = 0;
  longint unsigned release_latency_min = '1;
  longint unsigned release_latency_max = 0;
  longint unsigned hold_until = 0;
  int unsigned current_track = 0;
  bit current_must_pass = 1'b0;
  int unsigned reset_cycles = 0;

  function automatic int unsigned key_of(input logic [WorkerIdW-1:0] lane, input logic [EntryIdW-1:0] entry);
    return {lane, entry};
  endfunction

  // Failing tracks that hold a slot of the queue, from their handshake until their last layer enters the
  // ranking, the one in the input register included
  function automatic int unsigned failing_held();
    return int'(u_dut.u_feed.u_queue.held_q) - int'(u_dut.u_feed.u_queue.sent);
  endfunction

  task automatic load_vectors();
    int fd;
    int code;
    string kind;
    string line;
    int unsigned a;
    int unsigned b;

    // Check that the vectors were made for this build
    fd = open_vectors({dir, "/build.vec"});
    code = $fscanf(fd, "%d\n", a);
    if (code != 1) fail("build.vec short");
    $fclose(fd);
    if (a != int'(FIT_D0)) begin
      fail($sformatf("vectors made for FIT_D0 = %0d, testbench built with FIT_D0 = %0d", a, FIT_D0));
    end
    $display("tb_refit: FIT_D0 = %0d", FIT_D0);

    fd = open_vectors({dir, "/banks.vec"});
    for (int k = 0; k < 2; k++) begin
      code = $fscanf(fd, "%h\n", banks[k]);
      if (code != 1) fail("banks.vec short");
    end
    $fclose(fd);
    fd = open_vectors({dir, "/tracks.vec"});
    num_tracks = 0;
    while (num_tracks < MaxTracks && $fscanf(fd, "%h\n", tracks[num_tracks]) == 1) num_tracks++;
    $fclose(fd);
    fd = open_vectors({dir, "/expect.vec"});
    for (int unsigned k = 0; k < num_tracks; k++) begin
      code = $fscanf(fd, "%d %d\n", a, b);
      if (code != 2) fail("expect.vec short");
      exp_refit[k] = a[0];
      exp_drop[k]  = LayerW'(b);
    end
    $fclose(fd);
    fd = open_vectors({dir, "/labels.txt"});
    for (int unsigned k = 0; k < num_tracks; k++) begin
      int space;
      code  = $fgets(line, fd);
      space = 0;
      while (space < line.len() && line[space] != " ") space++;
      labels[k] = line.substr(space + 1, line.len() - 2);
    end
    $fclose(fd);
    fd = open_vectors({dir, "/ops.vec"});
    num_ops = 0;
    while (num_ops < MaxOps && $fscanf(
        fd, "%s %d %d\n", kind, a, b
    ) == 3) begin
      op_kind[num_ops]  = kind[0];
      op_arg[num_ops]   = a;
      op_track[num_ops] = b;
      num_ops++;
    end
    $fclose(fd);
    $display("tb_refit: %0d tracks, %0d operations", num_tracks, num_ops);
  endtask

  // Output ready: random hold-off, forced low during reset and hold periods
  always @(negedge clk) begin
    if (!rst_n || cycle < hold_until) out_if.ready <= 1'b0;
    else out_if.ready <= ($urandom_range(99) >= HoldOffPercent);
  end

  // Monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      owed_idx.delete();
      owed_cycle.delete();
      forward_idx.delete();
      if (in_if.ready) errors.error_at(cycle, "track_in.ready high during reset");
    end else begin
      if (in_if.valid && !in_if.ready) begin
        if (exp_refit[current_track]) failing_stalls++;
        else passing_stalls++;
        if (current_must_pass) begin
          if (failing_held() == RefitQueue) passing_held_full++;
          else errors.error_at(cycle, $sformatf("passing track %0d held off while the queue had room", current_track));
        end
      end
      if (out_if.valid && !out_if.ready) output_holds++;
      if (in_if.valid && in_if.ready) begin
        int unsigned key;
        key = key_of(tracks[current_track].lane, tracks[current_track].entry);
        if (owed_idx.exists(key))
          errors.error_at(cycle, $sformatf("track %0d taken while its entry is owed a command", current_track));
        owed_idx[key]   = current_track;
        owed_cycle[key] = cycle;
        if (!exp_refit[current_track]) forward_idx.push_back(current_track);
      end
      if (cmd_if.valid) begin
        int unsigned key;
        key = key_of(cmd_if.cmd.lane, cmd_if.cmd.entry);
        if (!owed_idx.exists(key)) begin
          errors.error_at(cycle, $sformatf(
                          "command for lane %0d entry %0d without a track", cmd_if.cmd.lane, cmd_if.cmd.entry));
        end else begin
          int unsigned idx;
          longint unsigned latency;
          idx = owed_idx[key];
          latency = cycle - owed_cycle[key];
          owed_idx.delete(key);
          owed_cycle.delete(key);
          commands++;
          if (cmd_if.cmd.refit != exp_refit[idx] || cmd_if.cmd.drop_layer != exp_drop[idx])
            errors.error_at(cycle, $sformatf(
                  "track %0d (%s): refit %0d drop %0d, expected refit %0d drop %0d",
                  idx,
                  labels[idx],
                  cmd_if.cmd.refit,
                  cmd_if.cmd.drop_layer,
                  exp_refit[idx],
                  exp_drop[idx]
                  ));
          if (labels[idx] != "realistic" && labels[idx] != "random" && labels[idx] != "queue fill"
              && labels[idx] != "passing while full")
            $display(
                "tb_refit: %s: refit %0d drop %0d after %0d cycles",
                labels[idx],
                cmd_if.cmd.refit,
                cmd_if.cmd.drop_layer,
                latency
            );
          if (cmd_if.cmd.refit) begin
            refits++;
            if (latency < refit_latency_min) refit_latency_min = latency;
            if (latency > refit_latency_max) refit_latency_max = latency;
          end else begin
            if (latency < release_latency_min) release_latency_min = latency;
            if (latency > release_latency_max) release_latency_max = latency;
          end
        end
      end
      if (out_if.valid && out_if.ready) begin
        if (forward_idx.size() == 0) begin
          errors.error_at(cycle, "output track that was not forwarded");
        end else begin
          int unsigned idx;
          idx = forward_idx.pop_front();
          forwarded++;
          if (out_if.trk != tracks[idx]) errors.error_at(cycle, $sformatf("track %0d forwarded changed", idx));
        end
      end
      if (owed_idx.size() + forward_idx.size() > max_held) max_held = owed_idx.size() + forward_idx.size();
    end
  end

  // Driver

  // Offer the track with the other verdict and then the track itself between two clock edges, so that the
  // stage is in the same state for both, and compare ready
  task automatic probe_ready(input int unsigned idx, output logic ready);
    track_t other;
    logic   other_ready;
    other = tracks[idx];
    if (exp_refit[idx]) begin
      other.state.chi2_rphi = '0;
      other.state.chi2_rz   = '0;
    end else begin
      other.layer_mask      = '1;
      other.refit           = 1'b0;
      other.state.chi2_rphi = '1;
      other.state.chi2_rz   = '1;
    end
    in_if.trk = other;
    #1;
    other_ready = in_if.ready;
    in_if.trk   = tracks[idx];
    #1;
    ready = in_if.ready;
    probes++;
    if (failing_held() == RefitQueue) probes_full++;
    if (ready !== other_ready) begin
      errors.error_at(cycle, $sformatf(
            "ready %0b for track %0d but %0b with the other verdict, %0d failing tracks queued",
            ready,
            idx,
            other_ready,
            failing_held()
            ));
    end
  endtask

  task automatic send(input int unsigned idx, input int unsigned gap, input bit must_pass = 1'b0);
    longint unsigned wait_start;
    logic ready;
    repeat (gap) @(negedge clk);
    in_if.valid = 1'b1;
    in_if.trk = tracks[idx];
    current_track = idx;
    current_must_pass = must_pass;
    if (reset_cycles != 0) begin
      // Reset with tracks in flight while this track waits, then take it in the first cycle
      rst_n = 1'b0;
      repeat (reset_cycles) @(negedge clk);
      rst_n = 1'b1;
      reset_cycles = 0;
      @(posedge clk);
      if (!in_if.ready) errors.error_at(cycle, "track not taken in the first cycle after reset");
      $display("tb_refit: reset with tracks in flight at cycle %0d", cycle);
    end else begin
      wait_start = cycle;
      forever begin
        probe_ready(idx, ready);
        @(posedge clk);
        if (ready) break;
        if (cycle - wait_start > Watchdog) fail("track not taken by the refit stage");
        @(negedge clk);
      end
    end
    @(negedge clk);
    in_if.valid = 1'b0;
    current_must_pass = 1'b0;
  endtask

  task automatic drain();
    longint unsigned start;
    start = cycle;
    while (owed_idx.size() != 0 || forward_idx.size() != 0 || !idle) begin
      @(posedge clk);
      if (cycle - start > Watchdog) fail("refit stage did not drain");
    end
    @(negedge clk);
  endtask

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    load_vectors();
    cfg_if.enable = 1'b1;
    cfg_if.active_bank = 1'b0;
    cfg_if.blk_layer = '0;
    cfg_if.bank[0] = banks[0];
    cfg_if.bank[1] = banks[1];
    in_if.valid = 1'b0;
    in_if.trk = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned k = 0; k < num_ops; k++) begin
      case (op_kind[k])
        "T": send(op_track[k], op_arg[k]);
        "P": send(op_track[k], op_arg[k], 1'b1);
        "W": drain();
        "R": reset_cycles = op_arg[k];
        "S": begin
          hold_until = cycle + longint'(op_arg[k]);
          $display("tb_refit: output held off for %0d cycles from cycle %0d", op_arg[k], cycle);
        end
        default: fail("unknown operation");
      endcase
    end
    drain();

    $display("tb_refit: %0d commands, %0d refits, %0d forwarded", commands, refits, forwarded);
    $display("tb_refit: decision latency %0d to %0d cycles for a refit, %0d to %0d for a release", refit_latency_min,
             refit_latency_max, release_latency_min, release_latency_max);
    $display(
        "tb_refit: input held off %0d cycles for passing and %0d for failing tracks, %0d output hold-off cycles, %0d tracks held at most",
        passing_stalls, failing_stalls, output_holds, max_held);
    $display("tb_refit: passing tracks held off %0d cycles while the queue held %0d failing tracks", passing_held_full,
             RefitQueue);
    $display("tb_refit: ready probed in %0d cycles with both verdicts, %0d of them with the queue full", probes,
             probes_full);
    if (passing_stalls == 0) errors.error_at(cycle, "the output hold-off never reached the input");
    if (failing_stalls == 0) errors.error_at(cycle, "the queue of failing tracks never held off the input");
    if (passing_held_full == 0) errors.error_at(cycle, "no passing track met a full queue");
    if (probes_full == 0) errors.error_at(cycle, "ready never probed with the queue full");
    if (refit_latency_min != RefitRankLatency)
      errors.error_at(cycle, $sformatf(
                      "shortest refit decision %0d cycles, expected %0d", refit_latency_min, RefitRankLatency));
    verdict(errors);
  end

endmodule
