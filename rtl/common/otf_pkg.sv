// Otoro-TF shared definitions

package otf_pkg;

  // Sizes of the full build
  localparam int unsigned NumLinks = 12;
  localparam int unsigned NumLayers = 6;
  localparam int unsigned NumCols = 32;
  localparam int unsigned NumRows = 64;
  localparam int unsigned NumWorkers = 6;
  localparam int unsigned NumEntries = 256;
  localparam int unsigned NumEventsInFlight = 4;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned NumHsBanks = 16;

  localparam int unsigned RowW = $clog2(NumRows);
  localparam int unsigned ColW = $clog2(NumCols);
  localparam int unsigned LayerW = 3;
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned WorkerIdW = 3;
  localparam int unsigned EntryIdW = 6;

  // Event limits
  localparam int unsigned MaxHits = 2048;
  localparam int unsigned HitIdxW = 11;
  localparam int unsigned HitCountW = 12;
  localparam int unsigned MaxCands = 128;
  localparam int unsigned CandIdW = 7;
  localparam int unsigned CandCountW = 8;
  localparam int unsigned BinHits = 4;
  localparam int unsigned BinCountW = 3;
  localparam int unsigned MaxCandHits = NumLayers * BinHits;
  localparam int unsigned CandBeatHits = 8;
  localparam int unsigned TagW = 8;

  // Link beat
  localparam int unsigned LinkW = 64;
  localparam int unsigned ModuleW = 12;
  localparam int unsigned LocalUW = 16;
  localparam int unsigned LocalVW = 16;
  localparam int unsigned BendW = 8;
  localparam int unsigned GeomBlocks = 16;
  localparam int unsigned GeomBlockW = 4;
  localparam int unsigned GeomBlockDepth = 256;
  localparam int unsigned GeomEntryW = 128;

  typedef enum logic [1:0] {
    BeatHit = 2'b00,
    BeatMarker = 2'b01,
    BeatRsvd2 = 2'b10,
    BeatRsvd3 = 2'b11
  } beat_type_e;

  typedef struct packed {
    beat_type_e btype;
    logic [ModuleW-1:0] module_id;
    logic signed [LocalUW-1:0] u;
    logic signed [LocalVW-1:0] v;
    logic signed [BendW-1:0] bend;
    logic [9:0] rsvd;
  } hit_beat_t;

  typedef struct packed {
    beat_type_e btype;
    logic [45:0] rsvd;
    logic [TagW-1:0] tag_n;
    logic [TagW-1:0] tag;
  } marker_beat_t;

  // Global hit position
  localparam int unsigned RadiusW = 16;
  localparam int unsigned PhiW = 20;
  localparam int unsigned ZW = 18;

  typedef struct packed {
    logic [RadiusW-1:0] r;
    logic signed [PhiW-1:0] phi;
    logic signed [ZW-1:0] z;
  } gpos_t;

  localparam int unsigned HsWordW = 64;
  localparam int unsigned HsBankDepth = MaxHits / NumHsBanks;
  localparam int unsigned HsAddrW = $clog2(HsBankDepth);
  localparam int unsigned HsRdLatency = 2;

  // Hough input
  localparam int unsigned HtFracW = 12;
  localparam int unsigned HtPhiW = 21;
  localparam int unsigned HtStepW = 15;

  // Fill flow control: geom latency bound and Hough FIFO hold margin
  localparam int unsigned GeomLatencyMax = 32;
  localparam int unsigned FillHoldMargin = 48;

  typedef struct packed {
    logic [HitIdxW-1:0] idx;
    logic signed [HtPhiW-1:0] phit;
    logic signed [HtStepW-1:0] step;
    logic [ColW-1:0] col_lo;
    logic [ColW-1:0] col_hi;
    logic win_valid;
  } ht_hit_t;

  // Hough bin word
  localparam int unsigned BinWordW = BinCountW + BinHits * HitIdxW;
  localparam int unsigned BinRdLatency = 2;

  typedef struct packed {
    logic [BinCountW-1:0] count;
    logic [BinHits-1:0][HitIdxW-1:0] idx;
  } bin_word_t;

  // Lane hit from ingress to geom
  typedef struct packed {
    logic [ModuleW-1:0] module_id;
    logic signed [LocalUW-1:0] u;
    logic signed [LocalVW-1:0] v;
    logic signed [BendW-1:0] bend;
    logic [HitIdxW-1:0] idx;
  } lane_hit_t;

  // Event error flags
  localparam int unsigned EvFlagW = 16;

  typedef enum int unsigned {
    FlagLinkFull = 0,
    FlagHitCap = 1,
    FlagMarkerTimeout = 2,
    FlagLinkResync = 3,
    FlagBadMarker = 4,
    FlagTagMismatch = 5,
    FlagTagJump = 6,
    FlagWrongLayer = 7,
    FlagBinFull = 8,
    FlagCandCap = 9,
    FlagDropped = 10,
    FlagBadHit = 11,
    FlagTrailerLost = 12,
    FlagNoVertex = 13,
    FlagSbLoMissing = 14,
    FlagSbHiMissing = 15
  } ev_flag_e;

  // Event record from ingress
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [EvFlagW-1:0] flags;
    logic [NumLinks-1:0] late_links;
    logic [HitCountW-1:0] hit_count;
    logic bank;
    logic hbuf;
  } event_rec_t;

  // Kalman state
  localparam int unsigned KfParMax = 5;
  localparam int unsigned KfCovMax = KfParMax * (KfParMax + 1) / 2;
  localparam int unsigned KfParW = 27;
  localparam int unsigned KfCovW = 27;
  localparam int unsigned Chi2W = 16;
  localparam int unsigned KfTagW = 16;
  localparam int unsigned KfMinorMantW = 18;
  localparam int unsigned KfMinorExpW = 6;

  // The r-z minor is carried only through the first two r-z updates of a candidate
  typedef struct packed {
    logic [KfMinorExpW-1:0] minor_exp;
    logic [KfMinorMantW-1:0] minor_mant;
    logic [KfParMax-1:0][KfParW-1:0] par;
    logic [KfCovMax-1:0][KfCovW-1:0] cov;
    logic [Chi2W-1:0] chi2_rphi;
    logic [Chi2W-1:0] chi2_rz;
    logic sat;
  } kf_state_t;

  typedef struct packed {
    logic [KfTagW-1:0] tag;
    logic [LayerW-1:0] layer;
    logic bank;
    kf_state_t state;
    gpos_t hit;
  } kf_req_t;

  typedef struct packed {
    logic [KfTagW-1:0] tag;
    kf_state_t state;
    logic [Chi2W-1:0] dchi2_rphi;
    logic [Chi2W-1:0] dchi2_rz;
  } kf_res_t;

  // Candidate beat from scan to the scheduler
  typedef struct packed {
    logic [LayerW-1:0] layer;
    logic [HitIdxW-1:0] idx;
    gpos_t pos;
  } cand_hit_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [CandIdW-1:0] cand;
    logic [ColW-1:0] col;
    logic [RowW-1:0] row;
    logic [NumLayers-1:0][BinCountW-1:0] counts;
    logic bank;
  } cand_hdr_t;

  typedef struct packed {
    logic header;
    logic last;
    cand_hdr_t hdr;
    logic [CandBeatHits-1:0] hit_valid;
    logic [CandBeatHits-1:0][$bits(cand_hit_t)-1:0] hits;
  } cand_beat_t;

  // Fitted track from the scheduler
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [CandIdW-1:0] cand;
    logic [ColW-1:0] col;
    logic [RowW-1:0] row;
    logic bank;
    kf_state_t state;
    logic [NumLayers-1:0] layer_mask;
    logic [NumLayers-1:0][HitIdxW-1:0] hit_idx;
    logic [NumLayers-1:0][Chi2W-1:0] dchi2;
    gpos_t [NumLayers-1:0] hit_pos;
    logic [WorkerIdW-1:0] lane;
    logic [EntryIdW-1:0] entry;
    logic refit;
  } track_t;

  // Refit decision back to the scheduler lane that holds the entry
  typedef struct packed {
    logic [WorkerIdW-1:0] lane;
    logic [EntryIdW-1:0] entry;
    logic refit;
    logic [LayerW-1:0] drop_layer;
  } refit_cmd_t;

  // Output words
  localparam int unsigned OutW = 128;

  // Vertex finder histogram and search
  localparam int unsigned PvBins = 256;
  localparam int unsigned PvBinW = $clog2(PvBins);
  localparam int unsigned PvWeightW = 8;
  localparam int unsigned PvBuckets = 16;
  localparam int unsigned PvShiftW = 4;
  localparam int unsigned PvShiftMax = 8;
  localparam int unsigned PvWindowW = 3;
  localparam int unsigned PvSumW = 12;
  localparam int unsigned PvZSumW = 20;
  localparam int unsigned PvCountW = 8;
  localparam int unsigned PvSearchLatency = 32;

  // Sideband duplicate removal
  localparam int unsigned SbSides = 2;
  localparam int unsigned SbSideLo = 0;
  localparam int unsigned SbSideHi = 1;
  localparam int unsigned SbW = 64;
  localparam int unsigned SbCap = 32;
  localparam int unsigned SbCountW = 8;
  localparam int unsigned SbRxDepth = 128;
  localparam int unsigned SbBufDepth = 256;
  localparam int unsigned SbEvents = 4;
  localparam int unsigned SbTimeoutW = 8;
  localparam int unsigned SbQoptW = 16;
  localparam int unsigned SbPhiW = 18;
  localparam int unsigned SbCotW = 14;
  localparam int unsigned SbZW = 14;
  localparam logic signed [SbPhiW-1:0] SectorPhi0 = 18'sd45753;

  typedef struct packed {
    logic [1:0] rsvd;
    logic signed [SbZW-1:0] z0;
    logic signed [SbCotW-1:0] cot_theta;
    logic signed [SbPhiW-1:0] phi0;
    logic signed [SbQoptW-1:0] qopt;
  } sb_track_t;

  typedef struct packed {
    logic [46:0] rsvd;
    logic dropped;
    logic [SbCountW-1:0] count;
    logic [TagW-1:0] tag;
  } sb_marker_t;

  typedef struct packed {
    logic is_trailer;
    logic [CandIdW-1:0] cand;
    logic flag_rsvd;
    logic flag_refit;
    logic flag_overlap;
    logic flag_sat;
    logic [NumLayers-1:0] layer_mask;
    logic [13:0] chi2_rz;
    logic [13:0] chi2_rphi;
    logic signed [15:0] d0;
    logic signed [15:0] z0;
    logic signed [15:0] cot_theta;
    logic signed [17:0] phi0;
    logic signed [15:0] qopt;
  } track_word_t;

  typedef struct packed {
    logic is_trailer;
    logic [TagW-1:0] tag;
    logic [CandCountW-1:0] track_count;
    logic [CandCountW-1:0] cand_count;
    logic [HitCountW-1:0] hit_count;
    logic bank;
    logic [EvFlagW-1:0] flags;
    logic [NumLinks-1:0] late_links;
    logic signed [15:0] vtx_z0;
    logic [PvSumW-1:0] vtx_sum;
    logic [PvCountW-1:0] vtx_tracks;
    logic [SbCountW-1:0] sb_removed;
    logic [17:0] rsvd;
  } trailer_word_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [CandIdW-1:0] cand;
    logic accept;
    logic [OutW-1:0] word;
  } retire_t;

  // Banked configuration
  localparam int unsigned MsBuckets = 16;
  localparam int unsigned MsW = 16;
  localparam int unsigned HitVarW = 16;

  typedef struct packed {
    logic [NumLinks-1:0] link_enable;
    logic [15:0] marker_timeout;
    logic [PhiW-1:0] sector_phi;
    logic [RadiusW-1:0] ref_radius;
    logic [15:0] phi_row_scale;
    logic [15:0] col_step_scale;
    logic [2:0] bend_tol;
    logic [2:0] majority;
    logic [13:0] chi2_cut_rphi;
    logic [13:0] chi2_cut_rz;
    logic [15:0] qopt_cut;
    logic [PhiW-1:0] overlap_band;
    logic [KfParMax-1:0][KfCovW-1:0] seed_cov;
    logic [NumLayers-1:0][HitVarW-1:0] hit_var_rphi;
    logic [NumLayers-1:0][HitVarW-1:0] hit_var_z;
    logic [NumLayers-1:0][MsBuckets-1:0][MsW-1:0] ms_rphi;
    logic [NumLayers-1:0][MsBuckets-1:0][MsW-1:0] ms_z;
    logic [PvShiftW-1:0] pv_bin_shift;
    logic [PvWindowW-1:0] pv_window;
    logic [PvSumW-1:0] pv_min_sum;
    logic [PvBuckets-1:0][PvWeightW-1:0] pv_weight;
    logic [SbSides-1:0] sb_enable;
    logic [SbTimeoutW-1:0] sb_timeout;
    logic [SbQoptW-1:0] sb_tol_qopt;
    logic [SbPhiW-1:0] sb_tol_phi0;
    logic [SbCotW-1:0] sb_tol_cot;
    logic [SbZW-1:0] sb_tol_z0;
  } bank_cfg_t;

  // Status pulses toward the counters
  typedef struct packed {
    logic [NumLinks-1:0] link_full;
    logic [NumLinks-1:0] bad_marker;
    logic [NumLinks-1:0] bad_hit;
    logic [NumLinks-1:0] stale_marker;
    logic wrong_layer;
    logic hit_cap;
    logic marker_timeout;
    logic tag_mismatch;
    logic tag_jump;
    logic bin_full;
    logic cand_cap;
    logic event_in;
    logic event_in_bank;
    logic event_out;
    logic event_out_bank;
    logic event_drop;
    logic event_drop_bank;
    logic event_vertex;
    logic trailer_lost;
    logic sat_track;
    logic refit;
    logic refit_reject;
    logic sb_removed;
    logic [SbSides-1:0] sb_missing;
    logic [SbSides-1:0] sb_rx_bad;
    logic [SbSides-1:0] sb_rx_lost;
  } stat_t;

endpackage
