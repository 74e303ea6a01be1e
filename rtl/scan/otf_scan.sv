// Hough scan

module otf_scan
  import otf_pkg::*;
  import otf_scan_pkg::*;
#(
    parameter int unsigned NUM_COLS = 32
) (
    input  logic                clk,
    input  logic                rst_n,
           otf_cfg_if.unit      cfg,
           otf_event_if.dst     ev,
           otf_bin_if.scan      bin,
           otf_hs_rd_if.scan    hs,
           otf_fill_ctl_if.scan fill,
           otf_slot_if.scan     slot,
           otf_cand_if.src      cand,
    output otf_pkg::stat_t      stat,
    output logic                idle
);

  localparam int unsigned FinishCountW = $clog2(FinishFifoDepth + 1);
  localparam int unsigned SentW = CandCountW + 1;

  typedef enum logic [1:0] {
    FrontIdle,
    FrontStart,
    FrontRun
  } front_e;

  // Completed fills per buffer
  logic [1:0] filled_q;
  logic [1:0] fill_full_q;

  // Front: start handshake and sweep of one event
  front_e front_q;
  logic drop_q;
  logic bin_full_q;
  logic [SlotW-1:0] slot_q;
  logic [2:0] majority_q;
  logic [2:0] majority_cfg;
  event_rec_t rec_q;
  logic ev_ready_q;
  logic take;
  logic start_fire;
  logic [FinishCountW-1:0] finish_count;

  logic sweep_done;
  logic cand_valid;
  cand_entry_t cand_entry;
  logic cand_pop;
  logic [CandCountW-1:0] cand_count;
  logic cand_cap;
  logic build_idle;

  // An event is taken only when the finish queue has room for it
  assign take = (front_q == FrontIdle) && ev.valid && filled_q[ev.rec.hbuf] &&
      (finish_count < FinishCountW'(FinishFifoDepth));
  assign start_fire = (front_q == FrontStart) && slot.start_ready;

  // Release the event one cycle after its slot start, from a register, so that no
  // path runs from the slot ports to the event ports. The record is held in rec_q
  // from the take, and no event is taken again before the sweep ends.
  assign ev.ready = ev_ready_q;

  // A majority of zero would make empty bins candidates
  assign majority_cfg = (cfg.bank[ev.rec.bank].majority == '0) ? 3'd1 : cfg.bank[ev.rec.bank].majority;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_q <= '0;
      fill_full_q <= '0;
      front_q <= FrontIdle;
      ev_ready_q <= 1'b0;
    end else begin
      ev_ready_q <= start_fire;
      if (bin.fill_done) begin
        filled_q[bin.fill_buf] <= 1'b1;
        fill_full_q[bin.fill_buf] <= bin.fill_bin_full;
      end
      unique case (front_q)
        FrontIdle: begin
          if (take) front_q <= FrontStart;
        end
        FrontStart: begin
          if (start_fire) begin
            filled_q[rec_q.hbuf] <= 1'b0;
            front_q <= FrontRun;
          end
        end
        FrontRun: begin
          if (sweep_done) front_q <= FrontIdle;
        end
        default: front_q <= FrontIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      rec_q <= ev.rec;
      bin_full_q <= fill_full_q[ev.rec.hbuf];
      majority_q <= majority_cfg;
    end
    if (start_fire) begin
      drop_q <= slot.start_drop;
      slot_q <= slot.start_slot;
    end
  end

  always_comb begin
    slot.start_valid = (front_q == FrontStart);
    slot.start_rec = rec_q;
    slot.start_rec.flags[FlagBinFull] = rec_q.flags[FlagBinFull] | bin_full_q;
  end

  // Sweep and pick
  otf_scan_sweep #(
      .NUM_COLS(NUM_COLS)
  ) u_sweep (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_fire),
      .hbuf      (rec_q.hbuf),
      .slot      (slot_q),
      .bank      (rec_q.bank),
      .majority  (majority_q),
      .drop      (drop_q),
      .rd_en     (bin.rd_en),
      .rd_buf    (bin.rd_buf),
      .rd_row    (bin.rd_row),
      .rd_data   (bin.rd_data),
      .clr_en    (bin.clr_en),
      .clr_buf   (bin.clr_buf),
      .clr_row   (bin.clr_row),
      .cand_valid(cand_valid),
      .cand_entry(cand_entry),
      .cand_pop  (cand_pop),
      .cand_count(cand_count),
      .cand_cap  (cand_cap),
      .done      (sweep_done)
  );

  // Candidate beats
  otf_scan_build u_build (
      .clk       (clk),
      .rst_n     (rst_n),
      .cand_valid(cand_valid),
      .cand_entry(cand_entry),
      .cand_pop  (cand_pop),
      .hs        (hs),
      .cand      (cand),
      .build_idle(build_idle)
  );

  // Back: swept events wait for their last beat, then release and report done
  finish_t finish_push;
  finish_t finish_head;
  logic finish_valid;
  logic finish_pop;
  logic done_wait_q;
  logic [SentW-1:0] sent_q;
  logic last_sent;
  logic complete;

  always_comb begin
    finish_push.hbuf = rec_q.hbuf;
    finish_push.drop = drop_q;
    finish_push.slot = slot_q;
    finish_push.count = cand_count;
    finish_push.flags = '0;
    finish_push.flags[FlagBinFull] = bin_full_q;
    finish_push.flags[FlagCandCap] = cand_cap;
  end

  otf_scan_fifo #(
      .Depth(FinishFifoDepth),
      .Width($bits(finish_t))
  ) u_finish_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (sweep_done),
      .push_data (finish_push),
      .pop       (finish_pop),
      .head_valid(finish_valid),
      .head_data (finish_head),
      .count     (finish_count)
  );

  // Beats of the next event follow the last beat of this one, so one counter serves both
  assign last_sent  = cand.valid && cand.ready && cand.beat.last;
  assign complete   = finish_valid && !done_wait_q && (sent_q >= SentW'(finish_head.count));
  assign finish_pop = (complete && finish_head.drop) || (done_wait_q && slot.done_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_wait_q <= 1'b0;
      sent_q <= '0;
      fill.release_valid <= 1'b0;
      fill.release_buf <= 1'b0;
    end else begin
      sent_q <= sent_q + SentW'(last_sent) - (complete ? SentW'(finish_head.count) : '0);
      fill.release_valid <= complete;
      fill.release_buf <= finish_head.hbuf;
      if (complete && !finish_head.drop) begin
        done_wait_q <= 1'b1;
      end else if (done_wait_q && slot.done_ready) begin
        done_wait_q <= 1'b0;
      end
    end
  end

  always_comb begin
    slot.done_valid = done_wait_q;
    slot.done_slot  = finish_head.slot;
    slot.done_count = finish_head.count;
    slot.done_flags = finish_head.flags;
  end

  // Counter pulse and idle
  always_comb begin
    stat = '0;
    stat.cand_cap = sweep_done && cand_cap;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= (front_q == FrontIdle) && (filled_q == '0) && !finish_valid && build_idle && !cand_valid;
    end
  end

endmodule
