// Vertex finder unit testbench

module tb_pvfind;
  import otf_pkg::*;
  import otf_tb_verdict_pkg::*;

  localparam int unsigned MaxLines = 16384;
  localparam int unsigned MaxOut = 16384;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned MaxReport = 20;
  localparam int unsigned TrackLatency = 2;
  localparam int KindTrack = 0;
  localparam int KindDropped = 1;
  localparam int KindSent = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [OutW-1:0] out_tdata;
  logic out_tvalid;
  logic out_tlast;
  logic out_tready = 1'b0;
  stat_t stat;
  logic idle;

  otf_cfg_if cfg_if ();
  otf_word_if in_if ();

  otf_pvfind dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_if),
      .in        (in_if),
      .out_tdata (out_tdata),
      .out_tvalid(out_tvalid),
      .out_tlast (out_tlast),
      .out_tready(out_tready),
      .stat      (stat),
      .idle      (idle)
  );

  always #5 clk = !clk;

  // Input lines and expected output words
  byte line_kind[MaxLines];
  int line_bank[MaxLines];
  logic [OutW-1:0] line_word[MaxLines];
  int line_ready[MaxLines];
  int line_gap[MaxLines];
  int line_shift[MaxLines][2];
  int line_window[MaxLines][2];
  int line_min[MaxLines][2];
  logic [127:0] line_weights[MaxLines][2];
  int num_lines;
  logic [OutW-1:0] exp_word[MaxOut];
  int exp_kind[MaxOut];
  int exp_bank[MaxOut];
  int exp_found[MaxOut];
  int num_exp;

  // Traffic state
  int cycle = 0;
  int ready_percent = 100;
  int gap_percent = 0;
  bit exact = 1'b1;
  bit hold_out = 1'b0;
  bit in_reset = 1'b1;

  // Scoreboard
  int take_cycle[$];
  bit take_exact[$];
  int out_index = 0;
  ErrorLog errors = new("tb_pvfind", MaxReport);
  int offer_cycle;
  bit offered = 1'b0;
  bit sent_last = 1'b0;
  int sent_bank_last;
  int sent_found_last;
  bit ready_due = 1'b0;
  int events_out = 0;
  int vertices_out = 0;
  int stalls = 0;
  int max_track_latency = 0;
  int max_trailer_latency = 0;

  task automatic load_vectors();
    int fd;
    string line;
    int n;
    fd = open_vectors("in.vec");
    num_lines = 0;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2) continue;
      if (num_lines >= MaxLines) fail("in.vec too long");
      line_kind[num_lines] = line[0];
      case (line[0])
        "S": begin
          n = $sscanf(
              line,
              "S %d %d %d %d %d %h %d %d %d %h",
              line_ready[num_lines],
              line_gap[num_lines],
              line_shift[num_lines][0],
              line_window[num_lines][0],
              line_min[num_lines][0],
              line_weights[num_lines][0],
              line_shift[num_lines][1],
              line_window[num_lines][1],
              line_min[num_lines][1],
              line_weights[num_lines][1]
          );
          if (n != 10) fail($sformatf("in.vec section line not understood: %s", line));
        end
        "W": begin
          n = $sscanf(line, "W %d %h", line_bank[num_lines], line_word[num_lines]);
          if (n != 2) fail($sformatf("in.vec word line not understood: %s", line));
        end
        "H", "R": ;
        default:  fail($sformatf("in.vec line not understood: %s", line));
      endcase
      num_lines++;
    end
    $fclose(fd);

    fd = open_vectors("out.vec");
    num_exp = 0;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2) continue;
      if (num_exp >= MaxOut) fail("out.vec too long");
      n = $sscanf(
          line,
          "%h %d %d %d",
          exp_word[num_exp],
          exp_kind[num_exp],
          exp_bank[num_exp],
          exp_found[num_exp]
      );
      if (n != 4) fail($sformatf("out.vec line not understood: %s", line));
      num_exp++;
    end
    $fclose(fd);
    $display("tb_pvfind: %0d input lines, %0d expected output words", num_lines, num_exp);
  endtask

  // Load both banks while the unit is idle
  task automatic load_banks(input int l);
    for (int b = 0; b < 2; b++) begin
      bank_cfg_t bank;
      bank = '0;
      bank.pv_bin_shift = PvShiftW'(line_shift[l][b]);
      bank.pv_window = PvWindowW'(line_window[l][b]);
      bank.pv_min_sum = PvSumW'(line_min[l][b]);
      for (int k = 0; k < PvBuckets; k++) bank.pv_weight[k] = line_weights[l][b][8*k+:8];
      cfg_if.bank[b] = bank;
    end
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (!(idle && take_cycle.size() == 0)) begin
      @(posedge clk);
      waited++;
      if (waited > 5000) fail("unit not idle 5,000 cycles after the last word");
    end
    #1;
  endtask

  // Offer one word and wait for its transfer
  task automatic send(input int bank, input logic [OutW-1:0] word);
    int waited = 0;
    if ($urandom_range(99) < gap_percent) repeat ($urandom_range(4, 1)) @(posedge clk);
    #1;
    in_if.valid = 1'b1;
    in_if.word  = word;
    in_if.bank  = bank[0];
    do begin
      @(posedge clk);
      waited++;
      if (waited > 20000) fail("word not taken within 20,000 cycles");
    end while (!in_if.ready);
    #1;
    in_if.valid = 1'b0;
    in_if.word  = 'x;
  endtask

  // Reset with the output held, losing the words inside
  task automatic reset_unit();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (4) begin
      @(posedge clk);
      #1;
      if (in_if.ready !== 1'b0) errors.error_at(cycle, "in.ready high during reset");
    end
    rst_n = 1'b1;
    in_reset = 1'b0;
    hold_out = 1'b0;
    take_cycle.delete();
    take_exact.delete();
    offered   = 1'b0;
    sent_last = 1'b0;
    #1;
    if (in_if.ready !== 1'b1) errors.error_at(cycle, "in.ready low in the first cycle after reset");
  endtask

  // Stimulus
  initial begin
    load_vectors();
    in_if.valid = 1'b0;
    in_if.word = '0;
    in_if.bank = 1'b0;
    cfg_if.enable = 1'b1;
    cfg_if.active_bank = 1'b0;
    cfg_if.blk_layer = '0;
    cfg_if.bank[0] = '0;
    cfg_if.bank[1] = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    in_reset = 1'b0;
    for (int l = 0; l < num_lines; l++) begin
      case (line_kind[l])
        "S": begin
          wait_idle();
          load_banks(l);
          ready_percent = line_ready[l];
          gap_percent = line_gap[l];
          exact = (ready_percent == 100);
          $display(
              "tb_pvfind: section at cycle %0d, ready %0d%%, gaps %0d%%, shifts %0d/%0d, windows %0d/%0d",
              cycle, ready_percent, gap_percent, line_shift[l][0], line_shift[l][1],
              line_window[l][0], line_window[l][1]);
        end
        "W": send(line_bank[l], line_word[l]);
        "H": hold_out = 1'b1;
        "R": reset_unit();
        default: ;
      endcase
    end
    wait_idle();
    repeat (10) @(posedge clk);
    if (out_index != num_exp)
      errors.error_at(cycle, $sformatf("%0d of %0d expected words seen", out_index, num_exp));
    $display("tb_pvfind: %0d words, %0d events out, %0d vertices, %0d stalled cycles", out_index,
             events_out, vertices_out, stalls);
    $display("tb_pvfind: largest latency %0d cycles for a track word, %0d for a held trailer",
             max_track_latency, max_trailer_latency);
    verdict(errors);
  end

  // Output backpressure
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) fail("watchdog");
    out_tready <= !hold_out && ($urandom_range(99) < ready_percent);
  end

  // Check every transfer against the model
  always @(posedge clk) begin
    stat_t stat_expected;

    if (rst_n && !in_reset) begin
      if (take_cycle.size() != 0 && idle) errors.error_at(cycle, "idle with words inside the unit");

      if (in_if.valid && in_if.ready) begin
        take_cycle.push_back(cycle);
        take_exact.push_back(exact);
      end

      if (out_tvalid && !out_tready) stalls++;

      // Latency at the first cycle a word is offered
      if (out_tvalid && !offered) begin
        int latency;
        int minimum;
        if (take_cycle.size() == 0) begin
          errors.error_at(cycle, "word offered that was never taken");
        end else begin
          latency = cycle - take_cycle[0];
          minimum = (out_tlast && !out_tdata[74+FlagDropped]) ? PvSearchLatency : TrackLatency;
          if (minimum == TrackLatency && latency > max_track_latency) max_track_latency = latency;
          if (minimum != TrackLatency && latency > max_trailer_latency)
            max_trailer_latency = latency;
          if (latency < minimum || (take_exact[0] && latency != minimum)) begin
            errors.error_at(cycle, $sformatf(
                  "word %0d offered %0d cycles after it was taken, expected %0d",
                  out_index,
                  latency,
                  minimum
                  ));
          end
        end
        offer_cycle = cycle;
      end
      offered = out_tvalid && !out_tready;

      // In a section without stalls the next event's first word is taken right after the trailer leaves
      if (ready_due && exact && !in_if.ready)
        errors.error_at(cycle, "in.ready low in the cycle after a trailer left");
      ready_due = 1'b0;

      // Counter pulses follow the sent trailers by one cycle
      stat_expected = '0;
      stat_expected.event_out = sent_last;
      stat_expected.event_out_bank = sent_last && sent_bank_last[0];
      stat_expected.event_vertex = sent_last && sent_found_last[0];
      if (stat !== stat_expected) begin
        errors.error_at(cycle, $sformatf("stat %h, expected %h", stat, stat_expected));
      end
      sent_last = 1'b0;

      if (out_tvalid && out_tready) begin
        if (out_index >= num_exp) begin
          errors.error_at(cycle, "more words than expected");
        end else begin
          if (out_tdata !== exp_word[out_index]) begin
            errors.error_at(cycle, $sformatf("word %0d is %h, expected %h", out_index, out_tdata,
                                             exp_word[out_index]));
          end
          if (out_tlast !== exp_word[out_index][OutW-1])
            errors.error_at(cycle, $sformatf("word %0d with wrong tlast", out_index));
          if (exp_kind[out_index] == KindSent) begin
            sent_last = 1'b1;
            sent_bank_last = exp_bank[out_index];
            sent_found_last = exp_found[out_index];
            ready_due = take_exact[0];
            events_out++;
            vertices_out += exp_found[out_index];
          end
        end
        out_index++;
        void'(take_cycle.pop_front());
        void'(take_exact.pop_front());
      end
    end
  end

endmodule
