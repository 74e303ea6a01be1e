// Configuration decode and defaults

package otf_cfg_pkg;
  import otf_pkg::*;

  // Register groups
  typedef enum logic [3:0] {
    AddrNone,
    AddrId,
    AddrCtrl,
    AddrStatus,
    AddrBuild,
    AddrCounter,
    AddrShadow,
    AddrBlockLayer,
    AddrGeoAddr,
    AddrGeoData,
    AddrGeoCmd
  } addr_kind_e;

  // Shadow registers
  typedef enum logic [4:0] {
    ShLinkEnable,
    ShMarkerTimeout,
    ShSectorPhi,
    ShRefRadius,
    ShPhiRowScale,
    ShColStepScale,
    ShBendTol,
    ShMajority,
    ShChi2CutRphi,
    ShChi2CutRz,
    ShQoptCut,
    ShOverlapBand,
    ShSeedCov,
    ShHitVarRphi,
    ShHitVarZ,
    ShMsRphi,
    ShMsZ,
    ShPvBinShift,
    ShPvWindow,
    ShPvMinSum,
    ShPvWeight,
    ShSbCtrl,
    ShSbTimeout,
    ShSbTolQopt,
    ShSbTolPhi0,
    ShSbTolCot,
    ShSbTolZ0
  } shadow_e;

  localparam int unsigned RegIndexW = 7;
  localparam int unsigned PvWeightWords = PvBuckets * PvWeightW / 32;
  localparam int unsigned NumEventCounters = 16;
  localparam int unsigned NumCounters = NumEventCounters + 2 * NumLinks + 5;
  localparam int unsigned CounterW = 32;
  localparam int unsigned CounterIdW = $clog2(NumCounters);
  localparam logic [31:0] IdValue = 32'h4F544612;

  // Counter order, event counters first
  typedef enum int unsigned {
    CntEventsIn,
    CntEventsOut,
    CntEventsDropped,
    CntWrongLayer,
    CntHitCap,
    CntMarkerTimeout,
    CntTagMismatch,
    CntTagJump,
    CntBinFull,
    CntCandCap,
    CntTrailerLost,
    CntSatTracks,
    CntBadHit,
    CntStaleMarker,
    CntRefits,
    CntRefitRejected,
    CntLinkFull,
    CntBadMarker = CntLinkFull + NumLinks,
    CntVertices = CntBadMarker + NumLinks,
    CntSbRemoved,
    CntSbMissing,
    CntSbRxBad,
    CntSbRxLost
  } counter_e;

  typedef struct packed {
    addr_kind_e kind;
    shadow_e shadow;
    logic [RegIndexW-1:0] index;
  } addr_dec_t;

  // Map an APB address to its register
  function automatic addr_dec_t decode(input logic [15:0] addr);
    logic [11:0] word;
    addr_dec_t dec;
    word = addr[13:2];
    dec  = '{kind: AddrNone, shadow: ShLinkEnable, index: '0};
    if (addr[1:0] != 2'b00 || addr[15:11] != 5'b0) return dec;
    if (word < 12'h004) begin
      dec.kind = (word == 12'h000) ? AddrId : (word == 12'h001) ? AddrCtrl :
          (word == 12'h002) ? AddrStatus : AddrBuild;
    end else if (word >= 12'h040 && word < 12'h040 + 12'(NumEventCounters)) begin
      dec.kind  = AddrCounter;
      dec.index = RegIndexW'(word - 12'h040);
    end else if (word >= 12'h050 && word < 12'h050 + 12'(NumLinks)) begin
      dec.kind  = AddrCounter;
      dec.index = RegIndexW'(word - 12'h050 + 12'(CntLinkFull));
    end else if (word >= 12'h060 && word < 12'h060 + 12'(NumLinks)) begin
      dec.kind  = AddrCounter;
      dec.index = RegIndexW'(word - 12'h060 + 12'(CntBadMarker));
    end else if (word >= 12'h06C && word <= 12'h070) begin
      dec.kind  = AddrCounter;
      dec.index = RegIndexW'(word - 12'h06C + 12'(CntVertices));
    end else if (word >= 12'h080 && word <= 12'h08B) begin
      dec.kind   = AddrShadow;
      dec.shadow = shadow_e'(word - 12'h080);
    end else if (word >= 12'h090 && word < 12'h090 + 12'(KfParMax)) begin
      dec.kind   = AddrShadow;
      dec.shadow = ShSeedCov;
      dec.index  = RegIndexW'(word - 12'h090);
    end else if (word >= 12'h098 && word < 12'h098 + 12'(NumLayers)) begin
      dec.kind   = AddrShadow;
      dec.shadow = ShHitVarRphi;
      dec.index  = RegIndexW'(word - 12'h098);
    end else if (word >= 12'h0A0 && word < 12'h0A0 + 12'(NumLayers)) begin
      dec.kind   = AddrShadow;
      dec.shadow = ShHitVarZ;
      dec.index  = RegIndexW'(word - 12'h0A0);
    end else if (word >= 12'h0A8 && word <= 12'h0AA) begin
      dec.kind   = AddrShadow;
      dec.shadow = shadow_e'(word - 12'h0A8 + 12'(ShPvBinShift));
    end else if (word >= 12'h0AC && word < 12'h0AC + 12'(PvWeightWords)) begin
      dec.kind   = AddrShadow;
      dec.shadow = ShPvWeight;
      dec.index  = RegIndexW'(word - 12'h0AC);
    end else if (word >= 12'h0B0 && word <= 12'h0B5) begin
      dec.kind   = AddrShadow;
      dec.shadow = shadow_e'(word - 12'h0B0 + 12'(ShSbCtrl));
    end else if (word >= 12'h0C0 && word < 12'h0C0 + 12'(GeomBlocks)) begin
      dec.kind  = AddrBlockLayer;
      dec.index = RegIndexW'(word - 12'h0C0);
    end else if (word == 12'h0E0) begin
      dec.kind = AddrGeoAddr;
    end else if (word >= 12'h0E1 && word <= 12'h0E4) begin
      dec.kind  = AddrGeoData;
      dec.index = RegIndexW'(word - 12'h0E1);
    end else if (word == 12'h0E5) begin
      dec.kind = AddrGeoCmd;
    end else if (word >= 12'h100 && word < 12'h100 + 12'(NumLayers * MsBuckets)) begin
      dec.kind   = AddrShadow;
      dec.shadow = ShMsRphi;
      dec.index  = RegIndexW'(word - 12'h100);
    end else if (word >= 12'h180 && word < 12'h180 + 12'(NumLayers * MsBuckets)) begin
      dec.kind   = AddrShadow;
      dec.shadow = ShMsZ;
      dec.index  = RegIndexW'(word - 12'h180);
    end
    return dec;
  endfunction

  // Merge the enabled bytes of a write into a register
  function automatic logic [31:0] merge_bytes(input logic [31:0] old, input logic [31:0] data,
                                              input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
    return result;
  endfunction

  // Accepted ranges of the clamped shadows
  localparam logic [RadiusW-1:0] RefRadiusMin = 16'd8000;
  localparam logic [RadiusW-1:0] RefRadiusMax = 16'd34560;
  localparam logic [HitVarW-1:0] HitVarRphiMin = 16'd5;
  localparam logic [HitVarW-1:0] HitVarZMin = 16'd1;
  localparam logic [HitVarW-1:0] HitVarMax = '1;
  localparam logic [PvShiftW-1:0] PvBinShiftMax = PvShiftW'(PvShiftMax);
  localparam logic [PvWindowW-1:0] PvWindowMin = PvWindowW'(1);
  localparam logic [PvWindowW-1:0] PvWindowMax = '1;
  localparam logic [SbTimeoutW-1:0] SbTimeoutMin = SbTimeoutW'(1);
  localparam logic [SbTimeoutW-1:0] SbTimeoutMax = '1;

  // Limit a written value to its accepted range
  function automatic logic [15:0] clamp_range(input logic [15:0] value, input logic [15:0] low,
                                              input logic [15:0] high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Default tables of the Kalman settings
  localparam logic [HitVarW-1:0] HitVarRphiDefault[NumLayers] = '{557, 284, 139, 108, 65, 43};
  localparam logic [HitVarW-1:0] HitVarZDefault[NumLayers] = '{164, 164, 164, 1475, 1475, 1475};
  localparam logic [KfCovW-1:0] SeedCovDefault = 27'h1000000;
  localparam logic [31:0] PvWeightDefault[PvWeightWords] = '{
      32'h20202010,
      32'h1114171C,
      32'h0B0C0D0F,
      32'h0809090A
  };
  localparam logic [MsW-1:0] MsRphiDefault[NumLayers][MsBuckets] = '{
      '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{2, 20, 54, 107, 176, 263, 368, 489, 629, 785, 959, 1151, 1360, 1586, 1829, 2091},
      '{9, 82, 227, 444, 734, 1096, 1531, 2039, 2618, 3271, 3996, 4793, 5663, 6605, 7620, 8707},
      '{
          19,
          169,
          470,
          921,
          1523,
          2275,
          3177,
          4230,
          5433,
          6786,
          8290,
          9945,
          11749,
          13704,
          15810,
          18066
      },
      '{
          30,
          272,
          754,
          1479,
          2444,
          3651,
          5100,
          6790,
          8721,
          10894,
          13308,
          15963,
          18860,
          21998,
          25378,
          28999
      },
      '{
          42,
          377,
          1046,
          2051,
          3390,
          5064,
          7073,
          9416,
          12095,
          15108,
          18456,
          22139,
          26157,
          30509,
          35197,
          40219
      }
  };
  localparam logic [MsW-1:0] MsZDefault[NumLayers][MsBuckets] = '{
      '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 3, 3, 4, 4, 5},
      '{0, 0, 1, 2, 3, 5, 7, 9, 12, 15, 18, 22, 26, 30, 35, 40},
      '{0, 1, 4, 8, 13, 19, 27, 36, 46, 58, 70, 85, 100, 116, 134, 154},
      '{0, 4, 11, 21, 35, 52, 73, 97, 124, 155, 189, 227, 268, 313, 361, 413},
      '{1, 8, 22, 44, 73, 109, 152, 202, 259, 324, 396, 475, 561, 654, 755, 862}
  };

  // Register values after power-on
  function automatic bank_cfg_t bank_default();
    bank_cfg_t bank;
    bank = '0;
    bank.link_enable = '1;
    bank.marker_timeout = 16'd512;
    bank.sector_phi = '0;
    bank.ref_radius = 16'h5140;
    bank.phi_row_scale = 16'h4800;
    bank.col_step_scale = 16'h474B;
    bank.bend_tol = 3'd2;
    bank.majority = 3'd5;
    bank.chi2_cut_rphi = 14'h0547;
    bank.chi2_cut_rz = 14'h05E1;
    bank.qopt_cut = 16'h5555;
    bank.overlap_band = 20'h00B61;
    for (int p = 0; p < KfParMax; p++) bank.seed_cov[p] = SeedCovDefault;
    for (int l = 0; l < NumLayers; l++) begin
      bank.hit_var_rphi[l] = HitVarRphiDefault[l];
      bank.hit_var_z[l] = HitVarZDefault[l];
      for (int b = 0; b < MsBuckets; b++) begin
        bank.ms_rphi[l][b] = MsRphiDefault[l][b];
        bank.ms_z[l][b] = MsZDefault[l][b];
      end
    end
    bank.pv_bin_shift = PvShiftW'(6);
    bank.pv_window = PvWindowW'(3);
    bank.pv_min_sum = PvSumW'(12'h020);
    for (int m = 0; m < PvWeightWords; m++) bank.pv_weight[m*4+:4] = PvWeightDefault[m];
    bank.sb_enable   = '0;
    bank.sb_timeout  = SbTimeoutW'(8'h80);
    bank.sb_tol_qopt = SbQoptW'(16'h0200);
    bank.sb_tol_phi0 = SbPhiW'(18'h00100);
    bank.sb_tol_cot  = SbCotW'(14'h0040);
    bank.sb_tol_z0   = SbZW'(14'h0040);
    return bank;
  endfunction

  localparam bank_cfg_t BankDefault = bank_default();

endpackage
