// Shadow registers and active banks

module otf_cfg_bank (
    input  logic                                              clk,
    input  logic                                              presetn,
    input  logic                                              rst_n,
    input  otf_cfg_pkg::shadow_e                              sel_shadow,
    input  logic                 [otf_cfg_pkg::RegIndexW-1:0] sel_index,
    output logic                 [                      31:0] rdata,
    input  logic                                              write,
    input  logic                 [                      31:0] wdata,
    input  logic                 [                       3:0] wstrb,
    input  logic                                              commit,
    input  logic                                              event_in,
    input  logic                                              event_in_bank,
    input  logic                                              event_out,
    input  logic                                              event_out_bank,
    input  logic                                              event_drop,
    input  logic                                              event_drop_bank,
    output otf_pkg::bank_cfg_t                                bank           [2],
    output logic                                              active_bank,
    output logic                                              commit_pending
);
  import otf_pkg::*;
  import otf_cfg_pkg::*;

  // Events in flight per bank stay well below this
  localparam int unsigned InFlightW = 6;
  // Cycles after a copy before the next one, covering the event_in report delay
  localparam int unsigned FlipGuard = 4;
  localparam int unsigned GuardW = $clog2(FlipGuard + 1);

  bank_cfg_t shadow_q;
  bank_cfg_t bank_q[2];
  logic active_q;
  logic pending_q;
  logic [1:0][InFlightW-1:0] in_flight_q;
  logic [GuardW-1:0] guard_q;
  logic drained;
  logic [1:0] copy_q;
  logic copy;

  logic [LayerW-1:0] sel_layer;
  logic [$clog2(MsBuckets)-1:0] sel_bucket;
  logic [31:0] read_value;
  logic [RadiusW-1:0] ref_radius_merged;
  logic [HitVarW-1:0] hit_var_rphi_merged;
  logic [HitVarW-1:0] hit_var_z_merged;
  logic [PvShiftW-1:0] pv_bin_shift_merged;
  logic [PvWindowW-1:0] pv_window_merged;
  logic [SbTimeoutW-1:0] sb_timeout_merged;
  logic [1:0] sel_weight;

  assign sel_layer = sel_index[6:4];
  assign sel_bucket = sel_index[3:0];
  assign sel_weight = sel_index[1:0];

  // Merge the written bytes of the clamped shadows
  assign ref_radius_merged = RadiusW'(merge_bytes(32'(shadow_q.ref_radius), wdata, wstrb));
  assign hit_var_rphi_merged = HitVarW'(merge_bytes(
      32'(shadow_q.hit_var_rphi[sel_index]), wdata, wstrb
  ));
  assign hit_var_z_merged = HitVarW'(merge_bytes(32'(shadow_q.hit_var_z[sel_index]), wdata, wstrb));
  assign pv_bin_shift_merged = PvShiftW'(merge_bytes(32'(shadow_q.pv_bin_shift), wdata, wstrb));
  assign pv_window_merged = PvWindowW'(merge_bytes(32'(shadow_q.pv_window), wdata, wstrb));
  assign sb_timeout_merged = SbTimeoutW'(merge_bytes(32'(shadow_q.sb_timeout), wdata, wstrb));

  // Shadow write, with the ranged registers clamped to their accepted ranges
  always_ff @(posedge clk) begin
    if (!presetn) begin
      shadow_q <= BankDefault;
    end else if (write) begin
      unique case (sel_shadow)
        ShLinkEnable:
        shadow_q.link_enable <= NumLinks'(merge_bytes(32'(shadow_q.link_enable), wdata, wstrb));
        ShMarkerTimeout:
        shadow_q.marker_timeout <= 16'(merge_bytes(32'(shadow_q.marker_timeout), wdata, wstrb));
        ShSectorPhi:
        shadow_q.sector_phi <= PhiW'(merge_bytes(32'(shadow_q.sector_phi), wdata, wstrb));
        ShRefRadius:
        shadow_q.ref_radius <= clamp_range(ref_radius_merged, RefRadiusMin, RefRadiusMax);
        ShPhiRowScale:
        shadow_q.phi_row_scale <= 16'(merge_bytes(32'(shadow_q.phi_row_scale), wdata, wstrb));
        ShColStepScale:
        shadow_q.col_step_scale <= 16'(merge_bytes(32'(shadow_q.col_step_scale), wdata, wstrb));
        ShBendTol: shadow_q.bend_tol <= 3'(merge_bytes(32'(shadow_q.bend_tol), wdata, wstrb));
        ShMajority: shadow_q.majority <= 3'(merge_bytes(32'(shadow_q.majority), wdata, wstrb));
        ShChi2CutRphi:
        shadow_q.chi2_cut_rphi <= 14'(merge_bytes(32'(shadow_q.chi2_cut_rphi), wdata, wstrb));
        ShChi2CutRz:
        shadow_q.chi2_cut_rz <= 14'(merge_bytes(32'(shadow_q.chi2_cut_rz), wdata, wstrb));
        ShQoptCut: shadow_q.qopt_cut <= 16'(merge_bytes(32'(shadow_q.qopt_cut), wdata, wstrb));
        ShOverlapBand:
        shadow_q.overlap_band <= PhiW'(merge_bytes(32'(shadow_q.overlap_band), wdata, wstrb));
        ShSeedCov:
        shadow_q.seed_cov[sel_index] <= KfCovW'(merge_bytes(
            32'(shadow_q.seed_cov[sel_index]), wdata, wstrb
        ));
        ShHitVarRphi:
        shadow_q.hit_var_rphi[sel_index] <= clamp_range(
            hit_var_rphi_merged, HitVarRphiMin, HitVarMax
        );
        ShHitVarZ:
        shadow_q.hit_var_z[sel_index] <= clamp_range(hit_var_z_merged, HitVarZMin, HitVarMax);
        ShMsRphi:
        shadow_q.ms_rphi[sel_layer][sel_bucket] <= MsW'(merge_bytes(
            32'(shadow_q.ms_rphi[sel_layer][sel_bucket]), wdata, wstrb
        ));
        ShMsZ:
        shadow_q.ms_z[sel_layer][sel_bucket] <= MsW'(merge_bytes(
            32'(shadow_q.ms_z[sel_layer][sel_bucket]), wdata, wstrb
        ));
        ShPvBinShift:
        shadow_q.pv_bin_shift <= PvShiftW'(clamp_range(
            16'(pv_bin_shift_merged), 16'd0, 16'(PvBinShiftMax)
        ));
        ShPvWindow:
        shadow_q.pv_window <= PvWindowW'(clamp_range(
            16'(pv_window_merged), 16'(PvWindowMin), 16'(PvWindowMax)
        ));
        ShPvMinSum:
        shadow_q.pv_min_sum <= PvSumW'(merge_bytes(32'(shadow_q.pv_min_sum), wdata, wstrb));
        ShPvWeight:
        shadow_q.pv_weight[sel_weight*4+:4] <= merge_bytes(
            shadow_q.pv_weight[sel_weight*4+:4], wdata, wstrb
        );
        ShSbCtrl:
        shadow_q.sb_enable <= SbSides'(merge_bytes(32'(shadow_q.sb_enable), wdata, wstrb));
        ShSbTimeout:
        shadow_q.sb_timeout <= SbTimeoutW'(clamp_range(
            16'(sb_timeout_merged), 16'(SbTimeoutMin), 16'(SbTimeoutMax)
        ));
        ShSbTolQopt:
        shadow_q.sb_tol_qopt <= SbQoptW'(merge_bytes(32'(shadow_q.sb_tol_qopt), wdata, wstrb));
        ShSbTolPhi0:
        shadow_q.sb_tol_phi0 <= SbPhiW'(merge_bytes(32'(shadow_q.sb_tol_phi0), wdata, wstrb));
        ShSbTolCot:
        shadow_q.sb_tol_cot <= SbCotW'(merge_bytes(32'(shadow_q.sb_tol_cot), wdata, wstrb));
        ShSbTolZ0: shadow_q.sb_tol_z0 <= SbZW'(merge_bytes(32'(shadow_q.sb_tol_z0), wdata, wstrb));
        default: ;
      endcase
    end
  end

  // Shadow read
  always_comb begin
    unique case (sel_shadow)
      ShLinkEnable: read_value = 32'(shadow_q.link_enable);
      ShMarkerTimeout: read_value = 32'(shadow_q.marker_timeout);
      ShSectorPhi: read_value = 32'(shadow_q.sector_phi);
      ShRefRadius: read_value = 32'(shadow_q.ref_radius);
      ShPhiRowScale: read_value = 32'(shadow_q.phi_row_scale);
      ShColStepScale: read_value = 32'(shadow_q.col_step_scale);
      ShBendTol: read_value = 32'(shadow_q.bend_tol);
      ShMajority: read_value = 32'(shadow_q.majority);
      ShChi2CutRphi: read_value = 32'(shadow_q.chi2_cut_rphi);
      ShChi2CutRz: read_value = 32'(shadow_q.chi2_cut_rz);
      ShQoptCut: read_value = 32'(shadow_q.qopt_cut);
      ShOverlapBand: read_value = 32'(shadow_q.overlap_band);
      ShSeedCov: read_value = 32'(shadow_q.seed_cov[sel_index]);
      ShHitVarRphi: read_value = 32'(shadow_q.hit_var_rphi[sel_index]);
      ShHitVarZ: read_value = 32'(shadow_q.hit_var_z[sel_index]);
      ShMsRphi: read_value = 32'(shadow_q.ms_rphi[sel_layer][sel_bucket]);
      ShMsZ: read_value = 32'(shadow_q.ms_z[sel_layer][sel_bucket]);
      ShPvBinShift: read_value = 32'(shadow_q.pv_bin_shift);
      ShPvWindow: read_value = 32'(shadow_q.pv_window);
      ShPvMinSum: read_value = 32'(shadow_q.pv_min_sum);
      ShPvWeight: read_value = shadow_q.pv_weight[sel_weight*4+:4];
      ShSbCtrl: read_value = 32'(shadow_q.sb_enable);
      ShSbTimeout: read_value = 32'(shadow_q.sb_timeout);
      ShSbTolQopt: read_value = 32'(shadow_q.sb_tol_qopt);
      ShSbTolPhi0: read_value = 32'(shadow_q.sb_tol_phi0);
      ShSbTolCot: read_value = 32'(shadow_q.sb_tol_cot);
      ShSbTolZ0: read_value = 32'(shadow_q.sb_tol_z0);
      default: read_value = '0;
    endcase
  end

  assign rdata = read_value;

  // Events in flight per bank
  // A sent trailer leaving the port and a drop in egress can end two events of one bank in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        in_flight_q[b] <= in_flight_q[b] + InFlightW'(event_in && (event_in_bank == 1'(b))) -
            InFlightW'(event_out && (event_out_bank == 1'(b))) -
            InFlightW'(event_drop && (event_drop_bank == 1'(b)));
      end
    end
  end

  // Decide the copy once the inactive bank has drained
  // An edge with rst_n low clears the counts and the guard, so it can decide the copy as well. A one-cycle
  // reset would otherwise leave the commit pending after the data path is out of reset.
  assign drained = presetn && pending_q && !copy &&
      (!rst_n || ((in_flight_q[!active_q] == '0) && (guard_q == '0)));

  // Each bank loads from a flop of its own, because the load fans out to every bit of the bank.
  always_ff @(posedge clk) begin
    if (!presetn) begin
      copy_q <= '0;
    end else begin
      copy_q <= drained ? {!active_q, active_q} : 2'b00;
    end
  end

  assign copy = |copy_q;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      pending_q <= 1'b0;
    end else if (copy) begin
      pending_q <= 1'b0;
    end else if (commit) begin
      pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_q <= '0;
    end else if (copy) begin
      guard_q <= GuardW'(FlipGuard);
    end else if (guard_q != '0) begin
      guard_q <= guard_q - 1'b1;
    end
  end

  // Banks and the active pointer survive either reset alone
  always_ff @(posedge clk) begin
    if (!presetn && !rst_n) begin
      bank_q[0] <= BankDefault;
      bank_q[1] <= BankDefault;
      active_q  <= 1'b0;
    end else begin
      if (copy_q[0]) bank_q[0] <= shadow_q;
      if (copy_q[1]) bank_q[1] <= shadow_q;
      if (copy) active_q <= !active_q;
    end
  end

  assign bank[0] = bank_q[0];
  assign bank[1] = bank_q[1];
  assign active_bank = active_q;
  assign commit_pending = pending_q;

endmodule
