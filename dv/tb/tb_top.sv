// Otoro-TF top-level testbench

// Vector records are read field by field and the resets are driven from two processes by design
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off MULTIDRIVEN
module tb_top;
  import otf_pkg::*;
  import tb_top_pkg::*;

  localparam int unsigned Links = 12;
  localparam logic [31:0] IdValue = 32'h4F54_4601;
  localparam logic [15:0] IdAddr = 16'h0000;
  localparam longint QuietCycles = 1000;
  localparam longint ApbTimeout = 20000;
  localparam longint ProgressEvery = 20000;
  localparam int unsigned MaxErrors = 20;
  // Register stages from a reset pin to the leaves of its tree
  localparam int unsigned ResetTreeDepth = 2;

  // First APB access after presetn, in edges after the last edge that sampled it low: the setup
  // phase is driven at ProbeStart, and the access completes after its one wait state at ProbeDone
  localparam longint ProbeStart = 3;
  localparam longint ProbeDone = 6;

  // Ports
  logic clk;
  logic rst_n;
  logic presetn;
  logic [Links-1:0][63:0] link_tdata;
  logic [Links-1:0] link_tvalid;
  logic [Links-1:0] link_tlast;
  logic [Links-1:0] link_tready;
  logic [127:0] trk_tdata;
  logic trk_tvalid;
  logic trk_tlast;
  logic trk_tready;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  otf_top u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .presetn    (presetn),
      .link_tdata (link_tdata),
      .link_tvalid(link_tvalid),
      .link_tlast (link_tlast),
      .link_tready(link_tready),
      .trk_tdata  (trk_tdata),
      .trk_tvalid (trk_tvalid),
      .trk_tlast  (trk_tlast),
      .trk_tready (trk_tready),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .pready     (pready),
      .prdata     (prdata),
      .pslverr    (pslverr)
  );

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Vector contents
  beat_t link_q[Links][$];
  apb_op_t apb_q[$];
  ctrl_op_t ctrl_q[$];
  expect_t expect_q[$];

  string case_dir;
  int out_fd;
  Xorshift bp_rng;
  Status status;

  longint cycle;
  longint end_cycle;
  longint beats_total;
  longint beats_sent;
  longint apb_total;
  longint apb_done;
  longint words_total;
  longint words_seen;
  longint trailers_seen;
  longint skipped;
  longint done_since;

  // Per-link marker bookkeeping for latency
  longint last_hit_edge[Links];

  // Output handshake state
  int bp_percent;
  bit ready_forced_low;
  bit out_hold;
  logic [127:0] out_hold_data;
  logic out_hold_last;

  // Reset tracking, edges at which each reset was last sampled low
  longint dp_low_edge;
  longint apb_low_edge;
  longint dp_resets;
  longint apb_resets;

  // APB master
  typedef enum int unsigned {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_state_e;

  apb_state_e apb_state;
  apb_op_t apb_cur;
  bit apb_probe;
  longint apb_start;

  // Load the four vector files
  task automatic load_case();
    VecFile vf;
    string  line;
    string  tok  [$];

    vf = new();
    if (!vf.open({case_dir, "/links.vec"})) status.error("cannot open links.vec");
    while (vf.next(
        tok
    )) begin
      beat_t b;
      int link;
      b.cycle = longint'(tok[0].atoi());
      link = tok[1].atoi();
      b.last = tok[2].atoi() != 0;
      b.data = 64'(parse_hex(tok[3]));
      if (link < 0 || link >= Links) status.error($sformatf("links.vec: bad link %0d", link));
      else link_q[link].push_back(b);
      beats_total++;
    end

    vf = new();
    if (!vf.open({case_dir, "/apb.vec"})) status.error("cannot open apb.vec");
    while (vf.next(
        tok
    )) begin
      apb_op_t op;
      op.cycle = longint'(tok[0].atoi());
      op.addr  = 16'(parse_hex(tok[2]));
      op.data  = '0;
      op.mask  = '1;
      if (tok[1] == "W") begin
        op.kind = OpWrite;
        op.data = 32'(parse_hex(tok[3]));
      end else if (tok[1] == "WE") begin
        op.kind = OpWriteErr;
        op.data = 32'(parse_hex(tok[3]));
      end else if (tok[1] == "R") begin
        op.kind = OpRead;
        op.data = 32'(parse_hex(tok[3]));
        op.mask = 32'(parse_hex(tok[4]));
      end else if (tok[1] == "RE") begin
        op.kind = OpReadErr;
      end else begin
        status.error({"apb.vec: unknown access ", tok[1]});
      end
      apb_q.push_back(op);
    end
    apb_total = longint'(apb_q.size());

    vf = new();
    if (!vf.open({case_dir, "/ctrl.vec"})) status.error("cannot open ctrl.vec");
    end_cycle = -1;
    while (vf.next(
        tok
    )) begin
      ctrl_op_t op;
      op.cycle = longint'(tok[0].atoi());
      op.value = (tok.size() > 2) ? tok[2].atoi() : 0;
      if (tok[1] == "RST_N") op.kind = CtrlRstN;
      else if (tok[1] == "PRESETN") op.kind = CtrlPresetN;
      else if (tok[1] == "READY") op.kind = CtrlReady;
      else if (tok[1] == "BP") op.kind = CtrlBackpressure;
      else if (tok[1] == "END") begin
        op.kind   = CtrlEnd;
        end_cycle = op.cycle;
      end else status.error({"ctrl.vec: unknown operation ", tok[1]});
      if (op.kind != CtrlEnd) ctrl_q.push_back(op);
    end
    if (end_cycle < 0) status.error("ctrl.vec has no END line");

    vf = new();
    if (!vf.open({case_dir, "/expect.vec"})) status.error("cannot open expect.vec");
    while (vf.next(
        tok
    )) begin
      expect_t e;
      e.mask = '1;
      if (tok.size() > 1) e.word = parse_hex(tok[1]);
      if (tok[0] == "S") begin
        e.kind = ExpSkip;
        e.word = '0;
      end else if (tok[0] == "K") e.kind = ExpTrack;
      else if (tok[0] == "T") e.kind = ExpTrailer;
      else if (tok[0] == "M") begin
        e.kind = ExpMasked;
        e.mask = parse_hex(tok[2]);
      end else status.error({"expect.vec: unknown word type ", tok[0]});
      expect_q.push_back(e);
    end
    words_total = longint'(expect_q.size());

    // Keep control operations in cycle order
    ctrl_q.sort() with (item.cycle);
  endtask

  // Apply control operations due at this cycle
  task automatic apply_ctrl();
    while (ctrl_q.size() > 0 && ctrl_q[0].cycle <= cycle) begin
      ctrl_op_t op;
      op = ctrl_q.pop_front();
      case (op.kind)
        CtrlRstN: begin
          rst_n <= op.value != 0;
          $display("[%0d] rst_n %0d", cycle, op.value);
        end
        CtrlPresetN: begin
          presetn <= op.value != 0;
          $display("[%0d] presetn %0d", cycle, op.value);
        end
        CtrlReady: begin
          ready_forced_low = (op.value == 0);
          $display("[%0d] output %s", cycle, ready_forced_low ? "stalled" : "released");
        end
        CtrlBackpressure: begin
          bp_percent = op.value;
          $display("[%0d] output backpressure %0d%%", cycle, op.value);
        end
        default: ;
      endcase
    end
  endtask

  // Check one output word against the next expected one
  task automatic check_word(logic [127:0] data, logic last);
    expect_t e;
    logic [127:0] mask;
    bit want_last;

    $fdisplay(out_fd, "%0d %s %032h", cycle, last ? "T" : "K", data);
    words_seen++;
    if (last) trailers_seen++;
    if (expect_q.size() == 0) begin
      status.error($sformatf(
                   "unexpected output word %0d at cycle %0d: %032h", words_seen - 1, cycle, data));
      return;
    end
    // Let any track words pass where the case skips an event's tracks
    if (expect_q[0].kind == ExpSkip) begin
      if (!last) begin
        skipped++;
        return;
      end
      void'(expect_q.pop_front());
      if (expect_q.size() == 0) begin
        status.error($sformatf(
                     "unexpected trailer %0d at cycle %0d: %032h", words_seen - 1, cycle, data));
        return;
      end
    end
    e = expect_q.pop_front();
    mask = e.mask;
    want_last = (e.kind != ExpTrack);
    if (last != want_last || (data & mask) != (e.word & mask)) begin
      status.error($sformatf(
                   "word %0d at cycle %0d: expected %s %032h mask %032h, seen %s %032h (%s)",
                   words_seen - 1,
                   cycle,
                   want_last ? "trailer" : "track",
                   e.word,
                   mask,
                   last ? "trailer" : "track",
                   data,
                   describe_word(
                       data
                   )
                   ));
    end
    if (last && (trailers_seen <= 10 || trailers_seen % 100 == 0)) begin
      $display("[%0d] trailer %0d: %s", cycle, trailers_seen, describe_word(data));
    end
  endtask

  // Check the result of a completed APB access
  task automatic check_apb(apb_op_t op, logic [31:0] rdata, logic err, bit probe);
    string what;
    what = $sformatf("%s %04h", probe ? "first-cycle read" : op_name(op.kind), op.addr);
    case (op.kind)
      OpWrite: if (err) status.error($sformatf("[%0d] APB %s ended with PSLVERR", cycle, what));
      OpWriteErr:
      if (!err) status.error($sformatf("[%0d] APB %s ended without PSLVERR", cycle, what));
      OpRead: begin
        if (err) status.error($sformatf("[%0d] APB %s ended with PSLVERR", cycle, what));
        else if ((rdata & op.mask) != (op.data & op.mask))
          status.error($sformatf(
                       "[%0d] APB %s read %08h, expected %08h under mask %08h",
                       cycle,
                       what,
                       rdata,
                       op.data,
                       op.mask
                       ));
      end
      OpReadErr:
      if (!err) status.error($sformatf("[%0d] APB %s ended without PSLVERR", cycle, what));
      default: ;
    endcase
  endtask

  // Drive the setup phase of one access
  task automatic apb_setup(apb_op_t op);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= (op.kind == OpWrite || op.kind == OpWriteErr);
    paddr <= op.addr;
    pwdata <= op.data;
    apb_cur   = op;
    apb_state = ApbSetup;
  endtask

  // Advance the APB master by one edge
  task automatic apb_step();
    case (apb_state)
      ApbSetup: begin
        penable <= 1'b1;
        apb_state = ApbAccess;
        apb_start = cycle;
      end
      ApbAccess: begin
        if (apb_probe && pready && cycle - apb_low_edge < ProbeDone) begin
          status.error($sformatf(
                       "[%0d] first access after presetn ended without its wait state", cycle));
        end
        if (pready) begin
          check_apb(apb_cur, prdata, pslverr, apb_probe);
          if (!apb_probe) apb_done++;
          apb_probe = 1'b0;
          apb_state = ApbIdle;
          psel <= 1'b0;
          penable <= 1'b0;
        end else if (apb_probe && cycle - apb_low_edge >= ProbeDone) begin
          status.error($sformatf(
                       "[%0d] APB access not accepted in the first cycle after presetn", cycle));
          apb_probe = 1'b0;
        end else if (cycle - apb_start > ApbTimeout) begin
          status.error(
              $sformatf(
              "[%0d] APB %s %04h hung without PREADY", cycle, op_name(apb_cur.kind), apb_cur.addr));
        end
      end
      default: ;
    endcase

    // Start the first-cycle probe or the next access from the file
    if (apb_state == ApbIdle) begin
      if (apb_low_edge > 0 && cycle - apb_low_edge == ProbeStart && presetn) begin
        apb_op_t op;
        op.cycle  = cycle;
        op.kind   = OpRead;
        op.addr   = IdAddr;
        op.data   = IdValue;
        op.mask   = '1;
        apb_probe = 1'b1;
        apb_setup(op);
      end else if (apb_q.size() > 0 && apb_q[0].cycle <= cycle) begin
        apb_setup(apb_q.pop_front());
      end
    end else if (apb_low_edge > 0 && cycle - apb_low_edge == ProbeStart && presetn) begin
      status.error($sformatf(
                   "[%0d] APB busy when presetn ended, first-cycle access not tried", cycle));
    end
  endtask

  // Check the port handshakes around each reset
  task automatic check_resets();
    longint since_dp;
    longint since_apb;
    since_dp  = cycle - dp_low_edge;
    since_apb = cycle - apb_low_edge;

    if (dp_low_edge > 0 && since_dp >= 1 && since_dp <= 3) begin
      if (link_tready != '0)
        status.error($sformatf(
                     "[%0d] link_tready %03h while the data path is in reset", cycle, link_tready));
      if (trk_tvalid)
        status.error($sformatf("[%0d] trk_tvalid while the data path is in reset", cycle));
    end
    if (dp_low_edge > 0 && since_dp == 4 && link_tready != '1)
      status.error($sformatf(
                   "[%0d] link_tready %03h in the first cycle after rst_n", cycle, link_tready));

    if (apb_low_edge > 0 && since_apb >= 1 && since_apb <= 3 && pready)
      status.error($sformatf("[%0d] pready while the APB side is in reset", cycle));

    if (!rst_n) begin
      if (dp_low_edge != cycle - 1 || cycle == 1) dp_resets++;
      dp_low_edge = cycle;
    end
    if (!presetn) begin
      if (apb_low_edge != cycle - 1 || cycle == 1) apb_resets++;
      apb_low_edge = cycle;
    end
  endtask

  // Accept link transfers and present the next beats
  task automatic step_links();
    for (int i = 0; i < Links; i++) begin
      if (link_tvalid[i] && link_tready[i]) begin
        beat_t b;
        b = link_q[i].pop_front();
        beats_sent++;
        if (b.last) begin
          $fdisplay(out_fd, "%0d E %0d %02h %0d", cycle, i, b.data[7:0], last_hit_edge[i]);
          last_hit_edge[i] = -1;
        end else begin
          last_hit_edge[i] = cycle;
        end
      end
    end
    for (int i = 0; i < Links; i++) begin
      if (link_q[i].size() > 0 && link_q[i][0].cycle <= cycle) begin
        link_tvalid[i] <= 1'b1;
        link_tdata[i]  <= link_q[i][0].data;
        link_tlast[i]  <= link_q[i][0].last;
      end else begin
        link_tvalid[i] <= 1'b0;
        link_tdata[i]  <= '0;
        link_tlast[i]  <= 1'b0;
      end
    end
  endtask

  // Observe the output and drive trk_tready
  task automatic step_output();
    bit ready_next;
    bit in_reset;
    in_reset = !rst_n || (dp_low_edge > 0 && cycle - dp_low_edge <= 1);
    if (trk_tvalid) begin
      if (out_hold && !in_reset && (trk_tdata != out_hold_data || trk_tlast != out_hold_last))
        status.error($sformatf("[%0d] output word changed before it was taken", cycle));
      if (trk_tready) begin
        check_word(trk_tdata, trk_tlast);
        out_hold = 1'b0;
      end else begin
        out_hold = 1'b1;
        out_hold_data = trk_tdata;
        out_hold_last = trk_tlast;
      end
    end else begin
      if (out_hold && !in_reset)
        status.error($sformatf("[%0d] trk_tvalid fell before the word was taken", cycle));
      out_hold = 1'b0;
    end

    ready_next = 1'b1;
    if (ready_forced_low) ready_next = 1'b0;
    else if (bp_percent > 0 && bp_rng.below(100) < bp_percent) ready_next = 1'b0;
    trk_tready <= ready_next;
  endtask

  // Report progress and decide when the run is over
  task automatic step_finish();
    bit inputs_done;
    if (cycle % ProgressEvery == 0) begin
      $display("[%0d] beats %0d/%0d, APB %0d/%0d, words %0d/%0d, trailers %0d", cycle, beats_sent,
               beats_total, apb_done, apb_total, words_seen, words_total, trailers_seen);
    end

    inputs_done = (beats_sent == beats_total) && (apb_q.size() == 0) && (apb_state == ApbIdle) &&
        (ctrl_q.size() == 0) && (expect_q.size() == 0);
    if (!inputs_done) done_since = -1;
    else if (done_since < 0) done_since = cycle;

    if (status.errors >= MaxErrors) finish_run();
    if (inputs_done && cycle - done_since >= QuietCycles) finish_run();
    if (cycle >= end_cycle) begin
      if (!inputs_done)
        status.error($sformatf(
                     "watchdog at cycle %0d: beats %0d/%0d, APB %0d/%0d, words %0d/%0d",
                     cycle,
                     beats_sent,
                     beats_total,
                     apb_done,
                     apb_total,
                     words_seen,
                     words_total
                     ));
      finish_run();
    end
  endtask

  task automatic finish_run();
    $fclose(out_fd);
    $display(
        "[%0d] beats %0d, APB accesses %0d, words %0d (%0d not compared), trailers %0d, resets %0d/%0d",
        cycle, beats_sent, apb_done, words_seen, skipped, trailers_seen, dp_resets, apb_resets);
    if (status.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", status.first, status.errors);
      $fatal(1, "top-level test failed");
    end
  endtask

  // Start of simulation
  initial begin
    int seed;
    status = new();
    cycle = 0;
    beats_total = 0;
    beats_sent = 0;
    apb_done = 0;
    words_seen = 0;
    trailers_seen = 0;
    skipped = 0;
    done_since = -1;
    dp_low_edge = 0;
    apb_low_edge = 0;
    dp_resets = 0;
    apb_resets = 0;
    bp_percent = 0;
    ready_forced_low = 1'b0;
    out_hold = 1'b0;
    apb_state = ApbIdle;
    apb_probe = 1'b0;
    foreach (last_hit_edge[i]) last_hit_edge[i] = -1;

    // Hold the design's checkers off until both resets have reached every leaf
    $assertoff;
    fork
      begin
        repeat (ResetTreeDepth + 2) @(posedge clk);
        $asserton;
      end
    join_none

    rst_n = 1'b0;
    presetn = 1'b0;
    link_tvalid = '0;
    link_tdata = '0;
    link_tlast = '0;
    trk_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = 4'hF;
    pprot = 3'b000;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    bp_rng = new(seed);
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("TEST FAILED: no +case=<dir> given");
      $fatal(1, "no case");
    end
    $display("[0] case %s, seed %0d", case_dir, seed);
    load_case();
    if (status.errors > 0) begin
      $display("TEST FAILED: %s", status.first);
      $fatal(1, "bad case");
    end
    out_fd = $fopen({case_dir, "/out.txt"}, "w");
    if (out_fd == 0) begin
      $display("TEST FAILED: cannot write out.txt");
      $fatal(1, "no output file");
    end
    $display(
        "[0] %0d beats, %0d APB accesses, %0d control operations, %0d expected words, end at %0d",
        beats_total, apb_total, ctrl_q.size(), words_total, end_cycle);

    // Operations of cycle 0 hold before the first edge
    apply_ctrl();
  end

  // One step per rising edge, sampling first and driving with nonblocking assignments
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    cycle = cycle + 1;
    check_resets();
    step_links();
    step_output();
    apb_step();
    apply_ctrl();
    step_finish();
  end

endmodule
