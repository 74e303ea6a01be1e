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

  typedef enum logic [1:0] {
    StateIdle,
    StateStart,
    StateRun,
    StateDone
  } state_e;

  // Completed fills per buffer
  logic [1:0] filled_q;
  logic [1:0] fill_full_q;
  logic take;

  // Event in progress
  state_e state_q;
  logic hbuf_q;
  logic bank_q;
  logic drop_q;
  logic bin_full_q;
  logic [SlotW-1:0] slot_q;
  logic [2:0] majority_q;
  logic start_fire;
  logic run_end;

  logic sweep_done;
  logic sweep_done_q;
  logic cand_valid;
  cand_entry_t cand_entry;
  logic cand_pop;
  logic [CandCountW-1:0] cand_count;
  logic cand_cap;
  logic build_idle;
  logic [2:0] majority_cfg;

  assign take = (state_q == StateIdle) && ev.valid && filled_q[ev.rec.hbuf];
  assign start_fire = (state_q == StateStart) && slot.start_ready;
  assign run_end = (state_q == StateRun) && sweep_done_q && !cand_valid && build_idle;
  assign ev.ready = start_fire;

  // A majority of zero would make empty bins candidates
  assign majority_cfg = (cfg.bank[ev.rec.bank].majority == '0) ? 3'd1 : cfg.bank[ev.rec.bank].majority;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_q <= '0;
      fill_full_q <= '0;
      state_q <= StateIdle;
      sweep_done_q <= 1'b0;
    end else begin
      if (bin.fill_done) begin
        filled_q[bin.fill_buf] <= 1'b1;
        fill_full_q[bin.fill_buf] <= bin.fill_bin_full;
      end
      if (sweep_done) begin
        sweep_done_q <= 1'b1;
      end
      unique case (state_q)
        StateIdle: begin
          if (take) state_q <= StateStart;
        end
        StateStart: begin
          if (start_fire) begin
            filled_q[hbuf_q] <= 1'b0;
            sweep_done_q <= 1'b0;
            state_q <= StateRun;
          end
        end
        StateRun: begin
          if (run_end) state_q <= drop_q ? StateIdle : StateDone;
        end
        StateDone: begin
          if (slot.done_ready) state_q <= StateIdle;
        end
        default: state_q <= StateIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      hbuf_q <= ev.rec.hbuf;
      bank_q <= ev.rec.bank;
      bin_full_q <= fill_full_q[ev.rec.hbuf];
      majority_q <= majority_cfg;
    end
    if (start_fire) begin
      drop_q <= slot.start_drop;
      slot_q <= slot.start_slot;
    end
  end

  // Event slot handshake with egress
  always_comb begin
    slot.start_valid = (state_q == StateStart);
    slot.start_rec = ev.rec;
    slot.start_rec.flags[FlagBinFull] = ev.rec.flags[FlagBinFull] | bin_full_q;
    slot.done_valid = (state_q == StateDone);
    slot.done_slot = slot_q;
    slot.done_count = cand_count;
    slot.done_flags = '0;
    slot.done_flags[FlagBinFull] = bin_full_q;
    slot.done_flags[FlagCandCap] = cand_cap;
  end

  // Release both buffers of the event once swept, cleared and sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill.release_valid <= 1'b0;
      fill.release_buf   <= 1'b0;
    end else begin
      fill.release_valid <= run_end;
      fill.release_buf   <= hbuf_q;
    end
  end

  // Sweep and pick
  otf_scan_sweep #(
      .NUM_COLS(NUM_COLS)
  ) u_sweep (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_fire),
      .hbuf      (hbuf_q),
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
      .slot      (slot_q),
      .bank      (bank_q),
      .hbuf      (hbuf_q),
      .cand_valid(cand_valid),
      .cand_entry(cand_entry),
      .cand_pop  (cand_pop),
      .hs        (hs),
      .cand      (cand),
      .build_idle(build_idle)
  );

  // Counter pulse and idle
  always_comb begin
    stat = '0;
    stat.cand_cap = run_end && cand_cap;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= (state_q == StateIdle) && (filled_q == '0);
    end
  end

endmodule
