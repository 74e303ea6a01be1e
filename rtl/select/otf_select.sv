// Track cuts, duplicate removal and overlap flag

module otf_select #(
    parameter int unsigned NUM_COLS = otf_pkg::NumCols,
    parameter int unsigned NUM_ROWS = otf_pkg::NumRows,
    parameter bit          FIT_D0   = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
           otf_cfg_if.unit   cfg,
           otf_track_if.dst  track,
           otf_retire_if.src ret,
    output otf_pkg::stat_t   stat
);
  import otf_pkg::*;

  localparam int unsigned Latency = otf_kf_pkg::KfExportLatency;
  // Room for every track in the export and cut stages, so the input never waits when egress is ready
  localparam int unsigned FifoDepth = 32;
  localparam int unsigned PtrW = $clog2(FifoDepth);
  localparam int unsigned CountW = $clog2(FifoDepth + 1);
  // Sector edge at 10 degrees as a 20-bit binary angle
  localparam logic [PhiW:0] EdgePhi = 21'd29127;
  localparam int unsigned QoptW = 16;

  if (FifoDepth < Latency + 4) begin : g_depth_check
    $error("otf_select: FIFO too shallow for the export latency");
  end

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [CandIdW-1:0] cand;
    logic [ColW-1:0] col;
    logic [RowW-1:0] row;
    logic bank;
    logic [NumLayers-1:0] layer_mask;
    logic refit;
    logic state_sat;
  } meta_t;

  logic ready_q;
  logic accept;
  logic [CountW-1:0] in_flight_q;
  logic [CountW-1:0] count;

  meta_t meta_in;
  meta_t meta_q[Latency];

  // Export outputs
  logic export_valid;
  logic signed [QoptW-1:0] qopt;
  logic signed [17:0] phi0;
  logic signed [15:0] cot_theta;
  logic signed [15:0] z0;
  logic signed [15:0] d0;
  logic [13:0] chi2_rphi;
  logic [13:0] chi2_rz;
  logic sat;
  logic [ColW-1:0] fit_col;
  logic [RowW-1:0] fit_row;
  logic on_grid;
  logic signed [PhiW-1:0] phit;

  // Cut stage A
  logic valid_a_q;
  logic [SlotW-1:0] slot_a_q;
  logic [CandIdW-1:0] cand_a_q;
  logic state_sat_a_q;
  track_word_t word_a_q;
  logic chi2_pass_a_q;
  logic bin_match_a_q;
  logic [QoptW:0] qopt_abs_a_q;
  logic [QoptW-1:0] qopt_cut_a_q;
  logic [PhiW:0] phit_abs_a_q;
  logic [PhiW:0] band_lo_a_q;
  logic [PhiW:0] band_hi_a_q;
  logic out_bank;
  logic [13:0] cut_rphi;
  logic [13:0] cut_rz;
  logic [QoptW-1:0] qopt_cut;
  logic [PhiW-1:0] overlap_band;

  // Cut stage B
  logic valid_b_q;
  retire_t ret_b_q;
  logic sat_b_q;
  logic refit_b_q;
  logic keep_b;
  logic overlap_b;
  track_word_t word_b;

  // FIFO toward egress
  retire_t fifo_q[FifoDepth];
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] wr_ptr;
  logic fifo_empty;
  logic pop;

  // Accept while every track in flight has a FIFO entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign track.ready = ready_q && ((in_flight_q + count) < CountW'(FifoDepth));
  assign accept = track.valid && track.ready;

  // Fitted state to track word fields
  otf_kf_export #(
      .NUM_COLS(NUM_COLS),
      .NUM_ROWS(NUM_ROWS),
      .FIT_D0  (FIT_D0)
  ) u_export (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (accept),
      .state     (track.trk.state),
      .ref_radius(cfg.bank[track.trk.bank].ref_radius),
      .out_valid (export_valid),
      .qopt      (qopt),
      .phi0      (phi0),
      .cot_theta (cot_theta),
      .z0        (z0),
      .d0        (d0),
      .chi2_rphi (chi2_rphi),
      .chi2_rz   (chi2_rz),
      .sat       (sat),
      .col       (fit_col),
      .row       (fit_row),
      .on_grid   (on_grid),
      .phit      (phit)
  );

  // Carry the candidate alongside the export
  assign meta_in = '{
          slot: track.trk.slot,
          cand: track.trk.cand,
          col: track.trk.col,
          row: track.trk.row,
          bank: track.trk.bank,
          layer_mask: track.trk.layer_mask,
          refit: track.trk.refit,
          state_sat: track.trk.state.sat
      };

  always_ff @(posedge clk) begin
    meta_q[0] <= meta_in;
    for (int i = 1; i < Latency; i++) meta_q[i] <= meta_q[i-1];
  end

  // Compare against the cuts of the event's bank
  assign out_bank = meta_q[Latency-1].bank;
  assign cut_rphi = cfg.bank[out_bank].chi2_cut_rphi;
  assign cut_rz = cfg.bank[out_bank].chi2_cut_rz;
  assign qopt_cut = cfg.bank[out_bank].qopt_cut;
  assign overlap_band = cfg.bank[out_bank].overlap_band;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_a_q <= 1'b0;
    end else begin
      valid_a_q <= export_valid;
    end
  end

  always_ff @(posedge clk) begin
    slot_a_q <= meta_q[Latency-1].slot;
    cand_a_q <= meta_q[Latency-1].cand;
    state_sat_a_q <= meta_q[Latency-1].state_sat;
    word_a_q <= '{
        is_trailer: 1'b0,
        cand: meta_q[Latency-1].cand,
        flag_rsvd: 1'b0,
        flag_refit: meta_q[Latency-1].refit,
        flag_overlap: 1'b0,
        flag_sat: sat,
        layer_mask: meta_q[Latency-1].layer_mask,
        chi2_rz: chi2_rz,
        chi2_rphi: chi2_rphi,
        d0: d0,
        z0: z0,
        cot_theta: cot_theta,
        phi0: phi0,
        qopt: qopt
    };
    chi2_pass_a_q <= (chi2_rphi <= cut_rphi) && (chi2_rz <= cut_rz);
    bin_match_a_q <= on_grid && (fit_col == meta_q[Latency-1].col) &&
        (fit_row == meta_q[Latency-1].row);
    qopt_abs_a_q <= qopt[QoptW-1] ? -{qopt[QoptW-1], qopt} : {1'b0, qopt};
    qopt_cut_a_q <= qopt_cut;
    phit_abs_a_q <= phit[PhiW-1] ? -{phit[PhiW-1], phit} : {1'b0, phit};
    band_lo_a_q <= ({1'b0, overlap_band} > EdgePhi) ? '0 : EdgePhi - {1'b0, overlap_band};
    band_hi_a_q <= EdgePhi + {1'b0, overlap_band};
  end

  // Decide and build the retirement
  assign keep_b = chi2_pass_a_q && bin_match_a_q && (qopt_abs_a_q <= {1'b0, qopt_cut_a_q});
  assign overlap_b = (phit_abs_a_q >= band_lo_a_q) && (phit_abs_a_q <= band_hi_a_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_b_q <= 1'b0;
    end else begin
      valid_b_q <= valid_a_q;
    end
  end

  always_comb begin
    word_b = word_a_q;
    word_b.flag_overlap = overlap_b;
  end

  always_ff @(posedge clk) begin
    ret_b_q.slot <= slot_a_q;
    ret_b_q.cand <= cand_a_q;
    ret_b_q.accept <= keep_b;
    ret_b_q.word <= word_b;
    sat_b_q <= state_sat_a_q;
    refit_b_q <= word_a_q.flag_refit;
  end

  // Retirement FIFO
  assign pop = ret.valid && ret.ready;

  otf_fifo_ptr #(
      .DEPTH(FifoDepth)
  ) u_ptr (
      .clk   (clk),
      .rst_n (rst_n),
      .push  (valid_b_q),
      .pop   (pop),
      .wr_ptr(wr_ptr),
      .rd_ptr(rd_ptr),
      .count (count),
      .empty (fifo_empty)
  );

  always_ff @(posedge clk) begin
    if (valid_b_q) fifo_q[wr_ptr] <= ret_b_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + CountW'(accept) - CountW'(valid_b_q);
    end
  end

  assign ret.valid = !fifo_empty;
  assign ret.ret   = fifo_q[rd_ptr];

  // Count saturated fits and rejected refits
  always_comb begin
    stat = '0;
    stat.sat_track = valid_b_q && sat_b_q;
    stat.refit_reject = valid_b_q && refit_b_q && !ret_b_q.accept;
  end

endmodule
