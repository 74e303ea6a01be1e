// Hit-drop refit decision

module otf_refit
  import otf_pkg::*;
  import otf_refit_pkg::*;
#(
    parameter bit FIT_D0 = 1'b1
) (
    input  logic            clk,
    input  logic            rst_n,
           otf_cfg_if.unit  cfg,
           otf_track_if.dst track_in,
           otf_track_if.src track_out,
           otf_refit_if.src refit,
    output otf_pkg::stat_t  stat,
    output logic            idle
);

  localparam int unsigned Chi2WordMax = 16383;
  localparam int unsigned BucketW = $clog2(MsBuckets);
  localparam int unsigned EgW = 40;
  localparam int unsigned TotalStage = 31;
  localparam int unsigned ReleaseCountW = $clog2(RefitReleases + 1);

  typedef struct packed {
    logic [LayerW-1:0] layer;
    logic [WorkerIdW-1:0] lane;
    logic [EntryIdW-1:0] entry;
  } meta_t;

  typedef struct packed {
    logic [WorkerIdW-1:0] lane;
    logic [EntryIdW-1:0]  entry;
  } release_t;

  // Fields held from cycle 1 to cycle 13
  typedef struct packed {
    logic signed [KfParW-1:0] p0;
    logic signed [KfParW-1:0] p2;
    logic signed [KfCovW-1:0] cov22;
    logic signed [KfCovW-1:0] cov23;
    logic signed [KfCovW-1:0] cov33;
    logic signed [KfParW-1:0] p4;
    logic [RefitRW-1:0] dr;
  } hold_a_t;

  // Fields held from cycle 2 to cycle 16
  typedef struct packed {
    logic signed [KfParW-1:0] p1;
    logic signed [KfParW-1:0] p3;
    logic signed [KfCovW-1:0] cov00;
    logic signed [KfCovW-1:0] cov01;
    logic signed [KfCovW-1:0] cov11;
    logic signed [KfCovW-1:0] cov04;
    logic signed [KfCovW-1:0] cov14;
    logic signed [KfCovW-1:0] cov44;
    logic [PhiW-1:0] phi;
    logic [ZW-1:0] z;
    logic [RefitVarW-1:0] var_rphi;
    logic [RefitVarW-1:0] var_z;
  } hold_b_t;

  typedef struct packed {
    logic [RefitTotalW-1:0] total;
    logic [LayerW-1:0] layer;
  } rank_t;

  logic fail;
  logic refit_wanted;
  logic take;
  logic forward_free;
  logic rank_free;
  refit_rank_t rank_in;

  // Apply select's chi-square comparison to the track word values
  always_comb begin
    logic [13:0] chi2_rphi;
    logic [13:0] chi2_rz;
    chi2_rphi = (track_in.trk.state.chi2_rphi > Chi2W'(Chi2WordMax)) ? 14'(Chi2WordMax) :
        14'(track_in.trk.state.chi2_rphi);
    chi2_rz = (track_in.trk.state.chi2_rz > Chi2W'(Chi2WordMax)) ? 14'(Chi2WordMax) :
        14'(track_in.trk.state.chi2_rz);
    fail = (chi2_rphi > cfg.bank[track_in.trk.bank].chi2_cut_rphi) ||
        (chi2_rz > cfg.bank[track_in.trk.bank].chi2_cut_rz);
    refit_wanted = (track_in.trk.layer_mask == '1) && !track_in.trk.refit && fail;
  end

  // Take a track only while both queues have room, whichever way it goes. Ready then comes from the
  // registered counts alone, and no path runs from the offered track back to the sender.
  assign track_in.ready = rst_n && rank_free && forward_free;
  assign take = track_in.valid && track_in.ready;

  // Register the track with its decision. The cuts and the offered track then end at this register and at the
  // slot counts, and the queues are written in the next cycle.
  logic   in_valid_q;
  logic   in_refit_q;
  track_t in_trk_q;
  logic   forward_push;
  logic   rank_push;

  always_ff @(posedge clk) begin
    if (!rst_n) in_valid_q <= 1'b0;
    else in_valid_q <= take;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      in_refit_q <= refit_wanted;
      in_trk_q   <= track_in.trk;
    end
  end

  assign forward_push = in_valid_q && !in_refit_q;
  assign rank_push = in_valid_q && in_refit_q;

  // Forwarded tracks
  logic forward_empty;

  otf_refit_queue #(
      .DEPTH     (RefitSlots),
      .WIDTH     ($bits(track_t)),
      .COUNT_SENT(1'b0)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .reserve  (take && !refit_wanted),
      .push     (forward_push),
      .push_trk (in_trk_q),
      .free     (forward_free),
      .out_valid(track_out.valid),
      .out_ready(track_out.ready),
      .out_trk  (track_out.trk),
      .empty    (forward_empty)
  );

  // Read d0 and its covariance as zero in a four-parameter build
  function automatic logic signed [KfCovW-1:0] cov_of(input logic [KfCovMax-1:0][KfCovW-1:0] cov,
                                                      input int unsigned i, input int unsigned j);
    if (!FIT_D0 && (i == 4 || j == 4)) return '0;
    return $signed(cov[refit_tri(i, j)]);
  endfunction

  always_comb begin
    rank_in.lane = in_trk_q.lane;
    rank_in.entry = in_trk_q.entry;
    rank_in.bank = in_trk_q.bank;
    rank_in.p0 = $signed(in_trk_q.state.par[0]);
    rank_in.p1 = $signed(in_trk_q.state.par[1]);
    rank_in.p2 = $signed(in_trk_q.state.par[2]);
    rank_in.p3 = $signed(in_trk_q.state.par[3]);
    rank_in.p4 = FIT_D0 ? $signed(in_trk_q.state.par[4]) : '0;
    rank_in.cov00 = cov_of(in_trk_q.state.cov, 0, 0);
    rank_in.cov01 = cov_of(in_trk_q.state.cov, 0, 1);
    rank_in.cov11 = cov_of(in_trk_q.state.cov, 1, 1);
    rank_in.cov04 = cov_of(in_trk_q.state.cov, 0, 4);
    rank_in.cov14 = cov_of(in_trk_q.state.cov, 1, 4);
    rank_in.cov44 = cov_of(in_trk_q.state.cov, 4, 4);
    rank_in.cov22 = cov_of(in_trk_q.state.cov, 2, 2);
    rank_in.cov23 = cov_of(in_trk_q.state.cov, 2, 3);
    rank_in.cov33 = cov_of(in_trk_q.state.cov, 3, 3);
    rank_in.hit_pos = in_trk_q.hit_pos;
  end

  // Failing tracks, fed to the ranking one layer per cycle
  logic issue_valid;
  logic [LayerW-1:0] issue_layer;
  refit_rank_t issue;
  logic rank_empty;

  otf_refit_feed u_feed (
      .clk        (clk),
      .rst_n      (rst_n),
      .reserve    (take && refit_wanted),
      .push       (rank_push),
      .push_trk   (rank_in),
      .free       (rank_free),
      .issue_valid(issue_valid),
      .issue_layer(issue_layer),
      .issue_trk  (issue),
      .empty      (rank_empty)
  );

  // Control pipeline of the layers
  logic [TotalStage:1] valid_q;
  meta_t meta_q[TotalStage:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TotalStage-1:1], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    meta_q[1] <= '{layer: issue_layer, lane: issue.lane, entry: issue.entry};
    for (int s = 2; s <= TotalStage; s++) meta_q[s] <= meta_q[s-1];
  end

  // Capture the layer's hit and the state, cycle 1
  logic signed [KfParW-1:0] p0_c;
  logic signed [KfParW-1:0] p1_c;
  logic signed [KfParW-1:0] p2_c;
  logic signed [KfParW-1:0] p3_c;
  logic signed [KfParW-1:0] p4_c;
  logic signed [KfCovW-1:0] cov00_c;
  logic signed [KfCovW-1:0] cov01_c;
  logic signed [KfCovW-1:0] cov11_c;
  logic signed [KfCovW-1:0] cov04_c;
  logic signed [KfCovW-1:0] cov14_c;
  logic signed [KfCovW-1:0] cov44_c;
  logic signed [KfCovW-1:0] cov22_c;
  logic signed [KfCovW-1:0] cov23_c;
  logic signed [KfCovW-1:0] cov33_c;
  gpos_t hit_q;
  logic bank_q;
  logic [RadiusW-1:0] rt_q;
  logic [BucketW-1:0] bucket_q;

  always_ff @(posedge clk) begin
    logic [KfParW-1:0] qopt_mag;
    qopt_mag = issue.p0[KfParW-1] ? KfParW'(-issue.p0) : KfParW'(issue.p0);
    bucket_q <= ((qopt_mag >> 20) > KfParW'(MsBuckets - 1)) ? BucketW'(MsBuckets - 1) :
        BucketW'(qopt_mag >> 20);
    p0_c <= issue.p0;
    p1_c <= issue.p1;
    p2_c <= issue.p2;
    p3_c <= issue.p3;
    p4_c <= issue.p4;
    cov00_c <= issue.cov00;
    cov01_c <= issue.cov01;
    cov11_c <= issue.cov11;
    cov04_c <= issue.cov04;
    cov14_c <= issue.cov14;
    cov44_c <= issue.cov44;
    cov22_c <= issue.cov22;
    cov23_c <= issue.cov23;
    cov33_c <= issue.cov33;
    hit_q <= issue.hit_pos[issue_layer];
    bank_q <= issue.bank;
    rt_q <= cfg.bank[issue.bank].ref_radius;
  end

  // Measurement variances of the layer, cycle 2
  logic [LayerW-1:0] layer_c;
  logic signed [RefitJacW-1:0] qh;
  logic [RefitVarW-1:0] var_rphi_q;
  logic [RefitVarW-1:0] var_z_q;
  logic [RefitRW-1:0] dr;

  assign layer_c = meta_q[1].layer;
  assign qh = RefitJacW'(p0_c >>> 9);
  assign dr = $signed({1'b0, hit_q.r}) - $signed({1'b0, rt_q});

  always_ff @(posedge clk) begin
    var_rphi_q <= RefitVarW'(cfg.bank[bank_q].hit_var_rphi[layer_c]) +
        RefitVarW'(cfg.bank[bank_q].ms_rphi[layer_c][bucket_q]);
    var_z_q <= RefitVarW'(cfg.bank[bank_q].hit_var_z[layer_c]) +
        RefitVarW'(cfg.bank[bank_q].ms_z[layer_c][bucket_q]);
  end

  // Terms at the reference radius, the lever in cycle 12 and rT times the series in cycle 13
  logic signed [EgW-1:0] rt_lever;
  logic signed [EgW-1:0] rt_g;
  logic signed [EgW-1:0] rt_gp;

  otf_refit_terms #(
      .FIT_D0     (FIT_D0),
      .ROUND_LEVER(1'b0)
  ) u_terms_ref (
      .clk   (clk),
      .radius(rt_q),
      .qh    (qh),
      .lever (rt_lever),
      .rg    (rt_g),
      .rgp   (rt_gp)
  );

  // Hold the state and hit fields until the steps that need them
  hold_a_t hold_a_in;
  hold_a_t hold_a_out;
  logic signed [KfParW-1:0] p0_q;
  logic signed [KfParW-1:0] p2_q;
  logic signed [KfCovW-1:0] cov22_q;
  logic signed [KfCovW-1:0] cov23_q;
  logic signed [KfCovW-1:0] cov33_q;
  logic signed [KfParW-1:0] p4_q;
  hold_b_t hold_b_in;
  hold_b_t hold_b_out;

  assign hold_a_in = '{
          p0: p0_c,
          p2: p2_c,
          cov22: cov22_c,
          cov23: cov23_c,
          cov33: cov33_c,
          p4: p4_c,
          dr: dr
      };

  otf_hold #(
      .W($bits(hold_a_t)),
      .N(12)
  ) u_hold_a (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (hold_a_in),
      .q    (hold_a_out)
  );

  always_ff @(posedge clk) begin
    p0_q <= hold_a_out.p0;
    p2_q <= hold_a_out.p2;
    cov22_q <= hold_a_out.cov22;
    cov23_q <= hold_a_out.cov23;
    cov33_q <= hold_a_out.cov33;
    p4_q <= hold_a_out.p4;
  end

  // Variances join the cycle 1 fields one cycle later
  logic signed [KfParW-1:0] p1_q;
  logic signed [KfParW-1:0] p3_q;
  logic signed [KfCovW-1:0] cov00_q;
  logic signed [KfCovW-1:0] cov01_q;
  logic signed [KfCovW-1:0] cov11_q;
  logic signed [KfCovW-1:0] cov04_q;
  logic signed [KfCovW-1:0] cov14_q;
  logic signed [KfCovW-1:0] cov44_q;
  logic [PhiW-1:0] phi_q;
  logic [ZW-1:0] z_q;

  always_ff @(posedge clk) begin
    p1_q <= p1_c;
    p3_q <= p3_c;
    cov00_q <= cov00_c;
    cov01_q <= cov01_c;
    cov11_q <= cov11_c;
    cov04_q <= cov04_c;
    cov14_q <= cov14_c;
    cov44_q <= cov44_c;
    phi_q <= hit_q.phi;
    z_q <= hit_q.z;
  end

  assign hold_b_in = '{
          p1: p1_q,
          p3: p3_q,
          cov00: cov00_q,
          cov01: cov01_q,
          cov11: cov11_q,
          cov04: cov04_q,
          cov14: cov14_q,
          cov44: cov44_q,
          phi: phi_q,
          z: z_q,
          var_rphi: var_rphi_q,
          var_z: var_z_q
      };

  otf_hold #(
      .W($bits(hold_b_t)),
      .N(14)
  ) u_hold_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (hold_b_in),
      .q    (hold_b_out)
  );

  // Ranking total of the layer in cycle 31
  logic [RefitTotalW-1:0] total;

  otf_refit_layer #(
      .FIT_D0(FIT_D0)
  ) u_layer (
      .clk     (clk),
      .r       (hit_q.r),
      .qh      (qh),
      .rt_lever(rt_lever),
      .rt_g    (rt_g),
      .rt_gp   (rt_gp),
      .dr      (hold_a_out.dr),
      .p0      (p0_q),
      .p2      (p2_q),
      .cov22   (cov22_q),
      .cov23   (cov23_q),
      .cov33   (cov33_q),
      .p4      (p4_q),
      .p1      (hold_b_out.p1),
      .p3      (hold_b_out.p3),
      .cov00   (hold_b_out.cov00),
      .cov01   (hold_b_out.cov01),
      .cov11   (hold_b_out.cov11),
      .cov04   (hold_b_out.cov04),
      .cov14   (hold_b_out.cov14),
      .cov44   (hold_b_out.cov44),
      .phi     (hold_b_out.phi),
      .z       (hold_b_out.z),
      .var_rphi(hold_b_out.var_rphi),
      .var_z   (hold_b_out.var_z),
      .total   (total)
  );

  // Keep the largest total of the track so far, the lower layer on a tie
  meta_t done;
  rank_t best_q;
  rank_t best;
  logic  rank_done;

  assign done = meta_q[TotalStage];

  always_comb begin
    if ((done.layer == '0) || (total > best_q.total)) best = '{total: total, layer: done.layer};
    else best = best_q;
  end

  always_ff @(posedge clk) begin
    if (valid_q[TotalStage]) best_q <= best;
  end

  assign rank_done = valid_q[TotalStage] && (done.layer == LayerW'(RefitLayerCycles - 1));

  // Releases wait while a refit command takes the port
  release_t release_q[RefitReleases];
  logic [RefitReleaseW-1:0] release_wr_q;
  logic [RefitReleaseW-1:0] release_rd_q;
  logic [ReleaseCountW-1:0] release_count_q;
  logic release_push;
  logic release_pop;

  assign release_push = forward_push;
  assign release_pop  = (release_count_q != '0) && !rank_done;

  always_ff @(posedge clk) begin
    if (release_push) begin
      release_q[release_wr_q] <= '{lane: in_trk_q.lane, entry: in_trk_q.entry};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_wr_q <= '0;
      release_rd_q <= '0;
      release_count_q <= '0;
    end else begin
      if (release_push) release_wr_q <= release_wr_q + 1'b1;
      if (release_pop) release_rd_q <= release_rd_q + 1'b1;
      release_count_q <= release_count_q + ReleaseCountW'(release_push) -
          ReleaseCountW'(release_pop);
    end
  end

  // Command port, a refit first
  logic cmd_valid_q;
  refit_cmd_t cmd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) cmd_valid_q <= 1'b0;
    else cmd_valid_q <= rank_done || release_pop;
  end

  always_ff @(posedge clk) begin
    if (rank_done) begin
      cmd_q <= '{lane: done.lane, entry: done.entry, refit: 1'b1, drop_layer: best.layer};
    end else begin
      cmd_q <= '{
          lane: release_q[release_rd_q].lane,
          entry: release_q[release_rd_q].entry,
          refit: 1'b0,
          drop_layer: '0
      };
    end
  end

  assign refit.valid = cmd_valid_q;
  assign refit.cmd   = cmd_q;

  // Count refit requests
  always_comb begin
    stat = '0;
    stat.refit = cmd_valid_q && cmd_q.refit;
  end

  assign idle = !in_valid_q && forward_empty && rank_empty && (valid_q == '0) && (release_count_q == '0) &&
      !cmd_valid_q;

endmodule
