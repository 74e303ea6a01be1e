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
  localparam int unsigned LastStage = RefitLatency - 1;

  typedef struct packed {
    logic [WorkerIdW-1:0] lane;
    logic [EntryIdW-1:0] entry;
    logic [RefitSlotW-1:0] slot;
    logic refit;
  } meta_t;

  // Fields held from cycle 1 to cycle 13
  typedef struct packed {
    logic signed [KfParW-1:0] p0;
    logic signed [KfParW-1:0] p2;
    logic signed [KfCovW-1:0] cov22;
    logic signed [KfCovW-1:0] cov23;
    logic signed [KfCovW-1:0] cov33;
    logic signed [KfParW-1:0] p4;
    logic [NumLayers-1:0][RefitRW-1:0] dr;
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
    logic [NumLayers-1:0][PhiW-1:0] phi;
    logic [NumLayers-1:0][ZW-1:0] z;
    logic [NumLayers-1:0][RefitVarW-1:0] var_rphi;
    logic [NumLayers-1:0][RefitVarW-1:0] var_z;
  } hold_b_t;

  typedef struct packed {
    logic [RefitTotalW-1:0] total;
    logic [LayerW-1:0] layer;
  } rank_t;

  logic take;
  logic slot_free;
  logic [RefitSlotW-1:0] slot;
  logic fail;
  logic refit_wanted;

  // Control pipeline
  logic [LastStage:1] valid_q;
  meta_t meta_q[LastStage:1];

  // Capture, cycle 1
  logic [KfParMax-1:0][KfParW-1:0] par_raw_q;
  logic [KfCovMax-1:0][KfCovW-1:0] cov_raw_q;
  gpos_t [NumLayers-1:0] hit_q;
  logic bank_q;
  logic [RadiusW-1:0] rt_q;

  // Take a track from the first cycle after reset, since every slot is free then
  assign track_in.ready = rst_n && slot_free;
  assign take = track_in.valid && track_in.ready;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LastStage-1:1], take};
    end
  end

  always_ff @(posedge clk) begin
    meta_q[1] <= '{
        lane: track_in.trk.lane,
        entry: track_in.trk.entry,
        slot: slot,
        refit: refit_wanted
    };
    for (int s = 2; s <= LastStage; s++) meta_q[s] <= meta_q[s-1];
  end

  always_ff @(posedge clk) begin
    par_raw_q <= track_in.trk.state.par;
    cov_raw_q <= track_in.trk.state.cov;
    hit_q   <= track_in.trk.hit_pos;
    bank_q  <= track_in.trk.bank;
    rt_q    <= cfg.bank[track_in.trk.bank].ref_radius;
  end

  // Bucket, variances and the reference terms, cycle 1
  logic signed [KfParW-1:0] par_q[KfParMax];
  logic signed [KfCovW-1:0] cov_q[KfParMax][KfParMax];
  logic [KfParW-1:0] qopt_mag;
  logic [BucketW-1:0] bucket;
  logic signed [RefitJacW-1:0] qh;
  logic [NumLayers-1:0][RefitVarW-1:0] var_rphi_q;
  logic [NumLayers-1:0][RefitVarW-1:0] var_z_q;
  logic [NumLayers-1:0][RefitRW-1:0] dr;

  // Read d0 and its covariance as zero in a four-parameter build
  always_comb begin
    for (int i = 0; i < KfParMax; i++) begin
      par_q[i] = (FIT_D0 || i < 4) ? $signed(par_raw_q[i]) : '0;
      for (int j = 0; j < KfParMax; j++) begin
        cov_q[i][j] = (FIT_D0 || (i < 4 && j < 4)) ? $signed(cov_raw_q[refit_tri(i, j)]) : '0;
      end
    end
  end

  assign qopt_mag = par_q[0][KfParW-1] ? KfParW'(-par_q[0]) : KfParW'(par_q[0]);
  assign bucket = (qopt_mag >> 20) > KfParW'(MsBuckets - 1) ? BucketW'(MsBuckets - 1) :
      BucketW'(qopt_mag >> 20);
  assign qh = RefitJacW'(par_q[0] >>> 9);

  always_ff @(posedge clk) begin
    for (int l = 0; l < NumLayers; l++) begin
      var_rphi_q[l] <= RefitVarW'(cfg.bank[bank_q].hit_var_rphi[l]) +
          RefitVarW'(cfg.bank[bank_q].ms_rphi[l][bucket]);
      var_z_q[l] <= RefitVarW'(cfg.bank[bank_q].hit_var_z[l]) +
          RefitVarW'(cfg.bank[bank_q].ms_z[l][bucket]);
    end
  end

  always_comb begin
    for (int l = 0; l < NumLayers; l++) begin
      dr[l] = $signed({1'b0, hit_q[l].r}) - $signed({1'b0, rt_q});
    end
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

  always_comb begin
    hold_a_in.p0 = par_q[0];
    hold_a_in.p2 = par_q[2];
    hold_a_in.cov22 = cov_q[2][2];
    hold_a_in.cov23 = cov_q[2][3];
    hold_a_in.cov33 = cov_q[3][3];
    hold_a_in.p4 = par_q[4];
    hold_a_in.dr = dr;
  end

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
  logic [NumLayers-1:0][PhiW-1:0] phi_q;
  logic [NumLayers-1:0][ZW-1:0] z_q;

  always_ff @(posedge clk) begin
    p1_q <= par_q[1];
    p3_q <= par_q[3];
    cov00_q <= cov_q[0][0];
    cov01_q <= cov_q[0][1];
    cov11_q <= cov_q[1][1];
    cov04_q <= cov_q[0][4];
    cov14_q <= cov_q[1][4];
    cov44_q <= cov_q[4][4];
    for (int l = 0; l < NumLayers; l++) begin
      phi_q[l] <= hit_q[l].phi;
      z_q[l]   <= hit_q[l].z;
    end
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

  // Ranking totals of the six layers in cycle 31
  logic [RefitTotalW-1:0] total[NumLayers];

  for (genvar l = 0; l < NumLayers; l++) begin : g_layer
    otf_refit_layer #(
        .FIT_D0(FIT_D0)
    ) u_layer (
        .clk     (clk),
        .r       (hit_q[l].r),
        .qh      (qh),
        .rt_lever(rt_lever),
        .rt_g    (rt_g),
        .rt_gp   (rt_gp),
        .dr      (hold_a_out.dr[l]),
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
        .phi     (hold_b_out.phi[l]),
        .z       (hold_b_out.z[l]),
        .var_rphi(hold_b_out.var_rphi[l]),
        .var_z   (hold_b_out.var_z[l]),
        .total   (total[l])
    );
  end

  // Pick the largest total, the lower layer on a tie
  function automatic rank_t pick(input rank_t low, input rank_t high);
    return (high.total > low.total) ? high : low;
  endfunction

  rank_t pair_q[3];
  rank_t quad_q;
  rank_t last_pair_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < 3; k++) begin
      pair_q[k] <= pick(
          '{total: total[2*k], layer: LayerW'(2 * k)},
          '{total: total[2*k+1], layer: LayerW'(2 * k + 1)}
      );
    end
    quad_q <= pick(pair_q[0], pair_q[1]);
    last_pair_q <= pair_q[2];
  end

  // Command and queue decision
  logic cmd_valid_q;
  refit_cmd_t cmd_q;
  meta_t last;
  logic [LayerW-1:0] drop_layer;

  assign last = meta_q[LastStage];
  assign drop_layer = (last_pair_q.total > quad_q.total) ? last_pair_q.layer : quad_q.layer;

  always_ff @(posedge clk) begin
    if (!rst_n) cmd_valid_q <= 1'b0;
    else cmd_valid_q <= valid_q[LastStage];
  end

  always_ff @(posedge clk) begin
    cmd_q <= '{
        lane: last.lane,
        entry: last.entry,
        refit: last.refit,
        drop_layer: last.refit ? drop_layer : '0
    };
  end

  assign refit.valid = cmd_valid_q;
  assign refit.cmd   = cmd_q;

  // Count refit requests
  always_comb begin
    stat = '0;
    stat.refit = cmd_valid_q && cmd_q.refit;
  end

  logic queue_empty;

  otf_refit_queue u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_take    (take),
      .in_trk     (track_in.trk),
      .in_free    (slot_free),
      .in_slot    (slot),
      .decide     (valid_q[LastStage]),
      .decide_keep(!last.refit),
      .decide_slot(last.slot),
      .out_valid  (track_out.valid),
      .out_ready  (track_out.ready),
      .out_trk    (track_out.trk),
      .empty      (queue_empty)
  );

  assign idle = queue_empty && !cmd_valid_q;

endmodule
