// Hough array unit testbench

module tb_hough;
  import otf_pkg::*;
  import otf_tb_verdict_pkg::*;

  localparam int unsigned Cols = 32;
  localparam int unsigned GeomDelay = 32;
  localparam int unsigned MaxEvents = 64;
  localparam int unsigned MaxCycles = 32768;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned NamedCases = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  otf_geom_if geo ();
  otf_fill_ctl_if fill ();
  otf_bin_if #(.NumCols(Cols)) bin ();
  stat_t stat;
  logic  idle;

  otf_hough #(
      .NUM_COLS(Cols)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .geo  (geo),
      .fill (fill),
      .bin  (bin),
      .stat (stat),
      .idle (idle)
  );

  // Layout size on the same hits, checked on its own columns
  localparam int unsigned SmallCols = 8;

  otf_fill_ctl_if fill_small ();
  otf_bin_if #(.NumCols(SmallCols)) bin_small ();
  stat_t stat_small;
  logic  idle_small;

  otf_hough #(
      .NUM_COLS(SmallCols)
  ) u_dut_small (
      .clk  (clk),
      .rst_n(rst_n),
      .geo  (geo),
      .fill (fill_small),
      .bin  (bin_small),
      .stat (stat_small),
      .idle (idle_small)
  );

  assign bin_small.rd_en   = bin.rd_en;
  assign bin_small.rd_buf  = bin.rd_buf;
  assign bin_small.rd_row  = bin.rd_row;
  assign bin_small.clr_en  = bin.clr_en;
  assign bin_small.clr_buf = bin.clr_buf;
  assign bin_small.clr_row = bin.clr_row;

  // Vectors
  typedef struct {
    string name;
    int unsigned first_cycle;
    int unsigned num_cycles;
    int unsigned gap;
    int reset_at;
    bit hbuf;
    bit bin_full;
    bit bin_full_small;
    int unsigned marks;
    int unsigned two_row;
    int unsigned full_marks;
    string needs;
  } event_t;

  event_t events[MaxEvents];
  int unsigned num_events = 0;
  logic [NumLayers-1:0] hit_valid[MaxCycles];
  ht_hit_t hit_data[MaxCycles][NumLayers];
  logic [BinWordW-1:0] expected[longint];

  function automatic longint word_key(int unsigned ev, int unsigned row, int unsigned col,
                                      int unsigned layer);
    return (longint'(ev) << 24) | (longint'(row) << 16) | (longint'(col) << 8) | longint'(layer);
  endfunction

  task automatic load_vectors();
    int fd;
    int code;
    string tag;
    int unsigned total_cycles = 0;
    fd = open_vectors("hough_vectors.txt");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1) break;
      if (tag == "#") begin
        void'($fgets(tag, fd));
      end else if (tag == "E") begin
        event_t ev;
        int unsigned words;
        int unsigned hbuf;
        int unsigned full;
        int unsigned full_small;
        code = $fscanf(
            fd,
            "%s %d %d %d %d %d %d %d %d %d %d %s",
            ev.name,
            ev.num_cycles,
            ev.gap,
            ev.reset_at,
            hbuf,
            full,
            words,
            full_small,
            ev.marks,
            ev.two_row,
            ev.full_marks,
            ev.needs
        );
        if (code != 12) fail("bad event line");
        ev.hbuf = hbuf[0];
        ev.bin_full = full[0];
        ev.bin_full_small = full_small[0];
        ev.first_cycle = total_cycles;
        for (int unsigned n = 0; n < ev.num_cycles; n++) begin
          logic [63:0] lane_word[NumLayers];
          logic [ 7:0] valid;
          code = $fscanf(
              fd,
              " H %h %h %h %h %h %h %h",
              valid,
              lane_word[0],
              lane_word[1],
              lane_word[2],
              lane_word[3],
              lane_word[4],
              lane_word[5]
          );
          if (code != 7) fail("bad hit line");
          hit_valid[total_cycles] = valid[NumLayers-1:0];
          for (int unsigned l = 0; l < NumLayers; l++) begin
            hit_data[total_cycles][l] = ht_hit_t'(lane_word[l][$bits(ht_hit_t)-1:0]);
          end
          total_cycles++;
        end
        for (int unsigned n = 0; n < words; n++) begin
          int unsigned row;
          int unsigned col;
          int unsigned layer;
          logic [63:0] word;
          code = $fscanf(fd, " W %d %d %d %h", row, col, layer, word);
          if (code != 4) fail("bad word line");
          expected[word_key(num_events, row, col, layer)] = word[BinWordW-1:0];
        end
        events[num_events] = ev;
        num_events++;
      end else if (tag == "END") begin
        break;
      end
    end
    $fclose(fd);
    $display("tb_hough: %0d events, %0d hit cycles, %0d expected bins", num_events, total_cycles,
             expected.num());
  endtask

  // Ingress model with the geom delay line
  typedef struct packed {
    logic [NumLayers-1:0] valid;
    ht_hit_t [NumLayers-1:0] ht;
    logic hbuf;
    logic eoe;
  } geo_beat_t;

  geo_beat_t pipe[GeomDelay];
  bit buf_busy[2];
  int unsigned eoe_cycle[MaxEvents];
  int unsigned checked_events = 0;
  int unsigned reset_release_cycle = 0;
  int unsigned ready_delay = 0;

  assign geo.valid = pipe[GeomDelay-1].valid;
  assign geo.ht = pipe[GeomDelay-1].ht;
  assign geo.hbuf = pipe[GeomDelay-1].hbuf;
  assign geo.eoe = pipe[GeomDelay-1].eoe;

  // Shift one beat into the delay line and wait for the next cycle
  task automatic tick(geo_beat_t beat);
    for (int unsigned n = GeomDelay - 1; n > 0; n--) pipe[n] = pipe[n-1];
    pipe[0] = beat;
    @(negedge clk);
  endtask

  task automatic issue_events();
    geo_beat_t idle_beat;
    idle_beat = '0;
    @(negedge clk);
    for (int unsigned e = 0; e < num_events; e++) begin
      event_t ev;
      int unsigned n;
      geo_beat_t beat;
      ev = events[e];
      repeat (ev.gap) tick(idle_beat);

      // A reset event starts from an idle array so that no other event is lost
      if (ev.reset_at >= 0) begin
        while (checked_events != e) tick(idle_beat);
      end

      // Wait for the buffer and for ready
      while (!fill.ready || !fill_small.ready || buf_busy[ev.hbuf]) tick(idle_beat);
      buf_busy[ev.hbuf] = 1'b1;
      clear_counts(ev.hbuf);
      issue_hbuf = ev.hbuf;
      n = 0;
      while (n < ev.num_cycles && !(ev.reset_at >= 0 && n == ev.reset_at)) begin
        if (!fill.hold && !fill_small.hold) begin
          beat.valid = hit_valid[ev.first_cycle+n];
          for (int unsigned l = 0; l < NumLayers; l++) beat.ht[l] = hit_data[ev.first_cycle+n][l];
          beat.hbuf = ev.hbuf;
          beat.eoe  = 1'b0;
          tick(beat);
          n++;
        end else begin
          tick(idle_beat);
        end
      end

      // Reset once part of the event has reached the cells
      if (ev.reset_at >= 0) begin
        repeat (GeomDelay + 10) tick(idle_beat);
        $display("tb_hough: %s: reset in mid-event at cycle %0d after %0d marks", ev.name, cycle,
                 cnt_marks[ev.hbuf]);
        if (cnt_marks[ev.hbuf] == 0) fail($sformatf("%s: no mark made before the reset", ev.name));
        reset_marks = cnt_marks[ev.hbuf];
        reset_hbuf = ev.hbuf;
        rst_n = 1'b0;
        for (int unsigned k = 0; k < GeomDelay; k++) pipe[k] = '0;
        repeat (ResetCycles) @(negedge clk);
        buf_busy[0] = 1'b0;
        buf_busy[1] = 1'b0;
        clear_counts(0);
        clear_counts(1);
        rst_n = 1'b1;
        reset_release_cycle = cycle;
        checked_events = e + 1;
        continue;
      end

      beat = '0;
      beat.hbuf = ev.hbuf;
      beat.eoe = 1'b1;
      eoe_cycle[e] = cycle + GeomDelay;
      tick(beat);
    end
    forever tick(idle_beat);
  endtask

  // Ready must follow the clear of both buffers
  always @(posedge clk) begin
    if (rst_n && fill.ready && ready_delay == 0 && cycle > reset_release_cycle) begin
      ready_delay = cycle - reset_release_cycle;
      if (ready_delay < NumRows) fail("ready before the buffers were cleared");
    end
    if (!rst_n) ready_delay = 0;
  end

  // Fill completions
  int unsigned done_queue[$];
  bit done_full[$];
  int unsigned done_cycle[$];
  int unsigned small_queue[$];
  bit small_full[$];

  always @(negedge clk) begin
    if (rst_n && bin.fill_done) begin
      done_queue.push_back(32'(bin.fill_buf));
      done_full.push_back(bin.fill_bin_full);
      done_cycle.push_back(cycle);
      if (stat.bin_full != bin.fill_bin_full) fail("stat.bin_full differs from fill_bin_full");
    end
    if (rst_n && bin_small.fill_done) begin
      small_queue.push_back(32'(bin_small.fill_buf));
      small_full.push_back(bin_small.fill_bin_full);
    end
  end

  // Readout and clear as the scan does it
  int unsigned fill_latency_max = 0;
  int unsigned fill_latency_sum = 0;
  int unsigned fill_latency_count = 0;

  task automatic check_events();
    for (int unsigned e = 0; e < num_events; e++) begin
      event_t ev;
      int unsigned buf_done;
      bit full;
      int unsigned at;
      int unsigned mismatches;
      bit small_full_seen;
      ev = events[e];
      if (ev.reset_at >= 0) begin
        wait (checked_events > e);
        continue;
      end
      while (done_queue.size() == 0) @(negedge clk);
      buf_done = done_queue.pop_front();
      full = done_full.pop_front();
      at = done_cycle.pop_front();
      while (small_queue.size() == 0) @(negedge clk);
      if (small_queue.pop_front() != 32'(ev.hbuf)) begin
        fail($sformatf("%s: fill_done of the small array for the wrong buffer", ev.name));
      end
      small_full_seen = small_full.pop_front();
      if (small_full_seen != ev.bin_full_small) begin
        fail($sformatf(
             "%s: small array fill_bin_full %0d, expected %0d",
             ev.name,
             small_full_seen,
             ev.bin_full_small
             ));
      end
      if (buf_done != 32'(ev.hbuf)) fail($sformatf("%s: fill_done for the wrong buffer", ev.name));
      if (full != ev.bin_full) begin
        fail($sformatf("%s: fill_bin_full %0d, expected %0d", ev.name, full, ev.bin_full));
      end
      if (ev.num_cycles > 20) begin
        fill_latency_sum += at - eoe_cycle[e];
        fill_latency_count++;
        if (at - eoe_cycle[e] > fill_latency_max) fill_latency_max = at - eoe_cycle[e];
      end
      mismatches = 0;
      for (int unsigned step = 0; step < NumRows + BinRdLatency; step++) begin
        @(negedge clk);
        bin.rd_en   <= (step < NumRows);
        bin.rd_buf  <= ev.hbuf;
        bin.rd_row  <= RowW'(step);
        bin.clr_en  <= (step >= BinRdLatency);
        bin.clr_buf <= ev.hbuf;
        bin.clr_row <= RowW'(step - BinRdLatency);
        if (step >= BinRdLatency) begin
          int unsigned row;
          row = step - BinRdLatency;
          for (int unsigned c = 0; c < Cols; c++) begin
            for (int unsigned l = 0; l < NumLayers; l++) begin
              logic [BinWordW-1:0] want;
              longint key;
              key  = word_key(e, row, c, l);
              want = expected.exists(key) ? expected[key] : '0;
              if (c < SmallCols && bin_small.rd_data[c][l] !== want) begin
                if (mismatches < 10) begin
                  $display(
                      "tb_hough: %s small array row %0d col %0d layer %0d: read %h, expected %h",
                      ev.name, row, c, l, bin_small.rd_data[c][l], want);
                end
                mismatches++;
              end
              if (bin.rd_data[c][l] !== want) begin
                if (mismatches < 10) begin
                  $display("tb_hough: %s row %0d col %0d layer %0d: read %h, expected %h", ev.name,
                           row, c, l, bin.rd_data[c][l], want);
                end
                mismatches++;
              end
            end
          end
        end
      end
      @(negedge clk);
      bin.rd_en  <= 1'b0;
      bin.clr_en <= 1'b0;
      @(negedge clk);
      @(negedge clk);
      if (mismatches != 0) fail($sformatf("%s: %0d bin words differ", ev.name, mismatches));
      check_case(ev);
      $display("tb_hough: %s checked, buffer %0d, bin full %0d, fill done %0d cycles after eoe",
               ev.name, ev.hbuf, full, at - eoe_cycle[e]);
      buf_busy[ev.hbuf] = 1'b0;
      checked_events = e + 1;
    end
  endtask

  // Hazard counts per buffer, so that each case sees only its own
  int unsigned cnt_marks[2];
  int unsigned cnt_two_row[2];
  int unsigned cnt_full[2];
  int unsigned cnt_fwd1[2];
  int unsigned cnt_fwd2[2];
  int unsigned cnt_bnd1[2];
  int unsigned cnt_bnd2[2];
  int unsigned cnt_stall[2];
  int unsigned cnt_hold[2];
  bit issue_hbuf = 1'b0;
  int unsigned reset_marks = 0;
  bit reset_hbuf = 1'b0;
  int unsigned total_fwd1 = 0;
  int unsigned total_fwd2 = 0;
  int unsigned total_bnd1 = 0;
  int unsigned total_bnd2 = 0;
  int unsigned total_stall = 0;
  int unsigned total_hold = 0;
  int unsigned total_full = 0;

  task automatic clear_counts(bit hbuf);
    cnt_marks[hbuf] = 0;
    cnt_two_row[hbuf] = 0;
    cnt_full[hbuf] = 0;
    cnt_fwd1[hbuf] = 0;
    cnt_fwd2[hbuf] = 0;
    cnt_bnd1[hbuf] = 0;
    cnt_bnd2[hbuf] = 0;
    cnt_stall[hbuf] = 0;
    cnt_hold[hbuf] = 0;
  endtask

  // A stall belongs to the event at the head of each nearly full write queue, hold to the event
  // being issued
  for (genvar l = 0; l < NumLayers; l++) begin : g_probe_lane
    always @(posedge clk) begin
      if (rst_n && u_dut.g_lane[l].u_lane.stall_q) total_stall++;
    end
    for (genvar c = 0; c < Cols; c++) begin : g_probe_col
      always @(posedge clk) begin
        if (rst_n && u_dut.g_lane[l].u_lane.stall_q &&
            u_dut.g_lane[l].u_lane.g_col[c].u_cell.nearly_full) begin
          cnt_stall[u_dut.g_lane[l].u_lane.g_col[c].u_cell.queue_q[0].hbuf]++;
        end
        if (rst_n && u_dut.g_lane[l].u_lane.g_col[c].u_cell.lo_ok &&
            u_dut.g_lane[l].u_lane.g_col[c].u_cell.hi_ok) begin
          cnt_two_row[u_dut.g_lane[l].u_lane.g_col[c].u_cell.mark_hbuf_q]++;
        end
        if (rst_n && u_dut.g_lane[l].u_lane.g_col[c].u_cell.s2_valid_q) begin
          automatic bit hbuf = u_dut.g_lane[l].u_lane.g_col[c].u_cell.s2_q.hbuf;
          cnt_marks[hbuf]++;
          if (u_dut.g_lane[l].u_lane.g_col[c].u_cell.w1_hit) begin
            cnt_fwd1[hbuf]++;
            total_fwd1++;
          end else if (u_dut.g_lane[l].u_lane.g_col[c].u_cell.w2_hit) begin
            cnt_fwd2[hbuf]++;
            total_fwd2++;
          end
          if (u_dut.g_lane[l].u_lane.g_col[c].u_cell.w1_valid_q &&
              u_dut.g_lane[l].u_lane.g_col[c].u_cell.w1_q.row ==
              u_dut.g_lane[l].u_lane.g_col[c].u_cell.s2_q.row &&
              u_dut.g_lane[l].u_lane.g_col[c].u_cell.w1_q.hbuf != hbuf) begin
            cnt_bnd1[hbuf]++;
            total_bnd1++;
          end
          if (u_dut.g_lane[l].u_lane.g_col[c].u_cell.w2_valid_q &&
              u_dut.g_lane[l].u_lane.g_col[c].u_cell.w2_q.row ==
              u_dut.g_lane[l].u_lane.g_col[c].u_cell.s2_q.row &&
              u_dut.g_lane[l].u_lane.g_col[c].u_cell.w2_q.hbuf != hbuf) begin
            cnt_bnd2[hbuf]++;
            total_bnd2++;
          end
          if (u_dut.g_lane[l].u_lane.g_col[c].u_cell.word_full) begin
            cnt_full[hbuf]++;
            total_full++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && fill.hold && fill.ready) begin
      cnt_hold[issue_hbuf]++;
      total_hold++;
    end
  end

  // Whether a comma-separated list names an item
  function automatic bit listed(string items, string item);
    int unsigned first = 0;
    for (int unsigned n = 0; n <= items.len(); n++) begin
      if (n == items.len() || items[n] == ",") begin
        if (items.substr(first, n - 1) == item) return 1'b1;
        first = n + 1;
      end
    end
    return 1'b0;
  endfunction

  // Compare the counts of a case with the reference and require its hazards
  int unsigned cases_passed = 0;

  task automatic check_case(event_t ev);
    bit hbuf;
    string seen;
    hbuf = ev.hbuf;
    if (cnt_marks[hbuf] != ev.marks || cnt_two_row[hbuf] != ev.two_row ||
        cnt_full[hbuf] != ev.full_marks) begin
      fail($sformatf(
           "%s: %0d marks, %0d two-row, %0d fifth-hit, expected %0d %0d %0d",
           ev.name,
           cnt_marks[hbuf],
           cnt_two_row[hbuf],
           cnt_full[hbuf],
           ev.marks,
           ev.two_row,
           ev.full_marks
           ));
    end
    if (listed(ev.needs, "two_row") && cnt_two_row[hbuf] == 0) fail({ev.name, ": no two-row mark"});
    if (listed(ev.needs, "fwd1") && cnt_fwd1[hbuf] == 0) fail({ev.name, ": no forward from w1"});
    if (listed(ev.needs, "fwd2") && cnt_fwd2[hbuf] == 0) fail({ev.name, ": no forward from w2"});
    if (listed(ev.needs, "bnd1") && cnt_bnd1[hbuf] == 0) fail({ev.name, ": no boundary at w1"});
    if (listed(ev.needs, "bnd2") && cnt_bnd2[hbuf] == 0) fail({ev.name, ": no boundary at w2"});
    if (listed(ev.needs, "stall") && cnt_stall[hbuf] == 0) fail({ev.name, ": no lane stall"});
    if (listed(ev.needs, "hold") && cnt_hold[hbuf] == 0) fail({ev.name, ": hold never raised"});
    if (listed(ev.needs, "after_reset") && (reset_marks == 0 || reset_hbuf != hbuf)) begin
      fail({ev.name, ": buffer not marked before the reset"});
    end
    if (listed(ev.needs, "full") && (cnt_full[hbuf] == 0 || !ev.bin_full)) begin
      fail({ev.name, ": no fifth hit"});
    end
    seen = $sformatf(
        "%0d marks, %0d two-row, %0d fifth-hit, forward %0d/%0d, boundary %0d/%0d, stalled queues %0d, hold %0d",
        cnt_marks[hbuf],
        cnt_two_row[hbuf],
        cnt_full[hbuf],
        cnt_fwd1[hbuf],
        cnt_fwd2[hbuf],
        cnt_bnd1[hbuf],
        cnt_bnd2[hbuf],
        cnt_stall[hbuf],
        cnt_hold[hbuf]
    );
    if (ev.needs != "-") begin
      $display("tb_hough: case %s (%s) passed: %s", ev.name, ev.needs, seen);
      cases_passed++;
    end
  endtask

  // Main sequence
  initial begin
    bin.rd_en   = 1'b0;
    bin.rd_buf  = 1'b0;
    bin.rd_row  = '0;
    bin.clr_en  = 1'b0;
    bin.clr_buf = 1'b0;
    bin.clr_row = '0;
    for (int unsigned n = 0; n < GeomDelay; n++) pipe[n] = '0;
    load_vectors();
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    fork
      issue_events();
      check_events();
    join_any
    wait (checked_events == num_events);
    repeat (20) @(negedge clk);
    if (!idle || !idle_small) fail("not idle at the end");
    $display("tb_hough: ready %0d cycles after reset", ready_delay);
    $display("tb_hough: fill done after eoe, mean %0d, max %0d cycles",
             fill_latency_sum / (fill_latency_count == 0 ? 1 : fill_latency_count),
             fill_latency_max);
    $display("tb_hough: forwarded from w1 %0d, from w2 %0d, boundary w1 %0d, boundary w2 %0d",
             total_fwd1, total_fwd2, total_bnd1, total_bnd2);
    $display("tb_hough: lane stall cycles %0d, hold cycles %0d, fifth-hit marks %0d", total_stall,
             total_hold, total_full);
    if (cases_passed != NamedCases) begin
      fail($sformatf("%0d named cases passed, expected %0d", cases_passed, NamedCases));
    end
    pass();
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("watchdog");
  end

endmodule
