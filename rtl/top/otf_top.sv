// Otoro-TF track finder and fitter

module otf_top #(
    parameter bit          FIT_D0         = 1'b1,
    parameter bit          HIT_DROP_REFIT = 1'b1,
    parameter int unsigned NUM_LINKS      = 12,
    parameter int unsigned NUM_COLS       = 32,
    parameter int unsigned NUM_ROWS       = 64,
    parameter int unsigned NUM_WORKERS    = 6,
    parameter int unsigned NUM_ENTRIES    = 256,
    parameter int unsigned NUM_EVENTS     = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       presetn,
    input  logic [NUM_LINKS-1:0][63:0] link_tdata,
    input  logic [NUM_LINKS-1:0]       link_tvalid,
    input  logic [NUM_LINKS-1:0]       link_tlast,
    output logic [NUM_LINKS-1:0]       link_tready,
    output logic [        127:0]       trk_tdata,
    output logic                       trk_tvalid,
    output logic                       trk_tlast,
    input  logic                       trk_tready,
    output logic [          1:0][63:0] sb_tx_tdata,
    output logic [          1:0]       sb_tx_tvalid,
    output logic [          1:0]       sb_tx_tlast,
    input  logic [          1:0][63:0] sb_rx_tdata,
    input  logic [          1:0]       sb_rx_tvalid,
    input  logic [          1:0]       sb_rx_tlast,
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    input  logic [         15:0]       paddr,
    input  logic [         31:0]       pwdata,
    input  logic [          3:0]       pstrb,
    input  logic [          2:0]       pprot,
    output logic                       pready,
    output logic [         31:0]       prdata,
    output logic                       pslverr
);
  import otf_pkg::*;

  // Reset tree leaves
  typedef enum int unsigned {
    LeafIngress,
    LeafGeom,
    LeafHitstore,
    LeafHough,
    LeafScan,
    LeafSched,
    LeafSelect,
    LeafEgress,
    LeafSideband,
    LeafPvfind,
    LeafCfg,
    LeafWorker0
  } dp_leaf_e;

  localparam int unsigned NumDpLeaves = LeafWorker0 + NUM_WORKERS;

  logic [NumDpLeaves-1:0] dp_rst_n;
  logic dp_rst_done;
  logic apb_rst_n;
  logic apb_rst_done;

  // Unit interfaces
  otf_cfg_if cfg_if ();
  otf_geotab_if geotab_if ();
  otf_lane_if lane_if ();
  otf_geom_if geom_if ();
  otf_fill_ctl_if fill_if ();
  otf_event_if event_if ();
  otf_hs_rd_if hs_rd_if ();
  otf_bin_if #(.NumCols(NUM_COLS)) bin_if ();
  otf_slot_if slot_if ();
  otf_cand_if cand_if ();
  otf_kf_if kf_if[NUM_WORKERS] ();
  otf_track_if sched_track_if ();
  otf_refit_if refit_if ();
  otf_track_if track_if ();
  otf_retire_if retire_if ();
  otf_word_if word_if ();
  otf_word_if pv_word_if ();
  otf_sb_if sb_tx_if[SbSides] ();
  otf_sb_if sb_rx_if[SbSides] ();

  stat_t ingress_stat;
  stat_t hough_stat;
  stat_t scan_stat;
  stat_t refit_stat;
  stat_t select_stat;
  stat_t egress_stat;
  stat_t sideband_stat;
  stat_t pvfind_stat;

  logic ingress_idle;
  logic geom_idle;
  logic hough_idle;
  logic scan_idle;
  logic sched_idle;
  logic refit_idle;
  logic egress_idle;
  logic sideband_idle;
  logic pvfind_idle;

  logic [NUM_LINKS-1:0][63:0] link_data_q;
  logic [NUM_LINKS-1:0] link_valid_q;
  logic [NUM_LINKS-1:0] link_last_q;

  logic [SbSides-1:0][SbW-1:0] sb_rx_data_q;
  logic [SbSides-1:0] sb_rx_valid_q;
  logic [SbSides-1:0] sb_rx_last_q;

  logic [OutW-1:0] pvfind_tdata;
  logic pvfind_tvalid;
  logic pvfind_tlast;

  // Reset trees
  otf_rst_tree #(
      .NumLeaves(NumDpLeaves)
  ) u_dp_rst (
      .clk       (clk),
      .rst_n_in  (rst_n),
      .rst_n_leaf(dp_rst_n),
      .done      (dp_rst_done)
  );

  otf_rst_tree #(
      .NumLeaves(1)
  ) u_apb_rst (
      .clk       (clk),
      .rst_n_in  (presetn),
      .rst_n_leaf(apb_rst_n),
      .done      (apb_rst_done)
  );

  // Link handshake follows reset-done
  assign link_tready = {NUM_LINKS{dp_rst_done}};

  // Register the link beats before ingress
  always_ff @(posedge clk) begin
    if (!dp_rst_n[LeafIngress]) begin
      link_valid_q <= '0;
    end else begin
      link_valid_q <= link_tvalid & link_tready;
    end
  end

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link_reg
    always_ff @(posedge clk) begin
      if (link_tvalid[link] && link_tready[link]) begin
        link_data_q[link] <= link_tdata[link];
        link_last_q[link] <= link_tlast[link];
      end
    end
  end

  // Register the sideband beats before the sideband unit, taken like the link beats
  always_ff @(posedge clk) begin
    if (!dp_rst_n[LeafSideband]) begin
      sb_rx_valid_q <= '0;
    end else begin
      sb_rx_valid_q <= sb_rx_tvalid & {SbSides{dp_rst_done}};
    end
  end

  for (genvar side = 0; side < SbSides; side++) begin : g_sb_link
    always_ff @(posedge clk) begin
      if (sb_rx_tvalid[side] && dp_rst_done) begin
        sb_rx_data_q[side] <= sb_rx_tdata[side];
        sb_rx_last_q[side] <= sb_rx_tlast[side];
      end
    end

    assign sb_rx_if[side].valid = sb_rx_valid_q[side];
    assign sb_rx_if[side].data = sb_rx_data_q[side];
    assign sb_rx_if[side].last = sb_rx_last_q[side];

    // Sideband handshake follows reset-done
    assign sb_tx_tdata[side] = sb_tx_if[side].data;
    assign sb_tx_tlast[side] = sb_tx_if[side].last;
    assign sb_tx_tvalid[side] = sb_tx_if[side].valid && dp_rst_done;
  end

  // Configuration
  otf_cfg #(
      .FIT_D0        (FIT_D0),
      .HIT_DROP_REFIT(HIT_DROP_REFIT),
      .NUM_COLS      (NUM_COLS),
      .NUM_WORKERS   (NUM_WORKERS)
  ) u_cfg (
      .clk         (clk),
      .presetn     (apb_rst_n),
      .rst_n       (dp_rst_n[LeafCfg]),
      .apb_rst_done(apb_rst_done),
      .dp_rst_done (dp_rst_done),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .pready      (pready),
      .prdata      (prdata),
      .pslverr     (pslverr),
      .cfg         (cfg_if),
      .geotab      (geotab_if)
  );

  assign cfg_if.stat = ingress_stat | hough_stat | scan_stat | refit_stat | select_stat | egress_stat |
      sideband_stat | pvfind_stat;
  assign cfg_if.late_valid = event_if.valid && event_if.ready;
  assign cfg_if.late_links = event_if.rec.late_links;
  assign cfg_if.dp_idle = ingress_idle && geom_idle && hough_idle && scan_idle && sched_idle &&
      refit_idle && egress_idle && sideband_idle && pvfind_idle;

  // Front end
  otf_ingress #(
      .NUM_LINKS(NUM_LINKS)
  ) u_ingress (
      .clk       (clk),
      .rst_n     (dp_rst_n[LeafIngress]),
      .link_tdata(link_data_q),
      .link_valid(link_valid_q),
      .link_tlast(link_last_q),
      .cfg       (cfg_if),
      .lane      (lane_if),
      .ev        (event_if),
      .fill      (fill_if),
      .stat      (ingress_stat),
      .idle      (ingress_idle)
  );

  otf_geom u_geom (
      .clk   (clk),
      .rst_n (dp_rst_n[LeafGeom]),
      .cfg   (cfg_if),
      .geotab(geotab_if),
      .lane  (lane_if),
      .geo   (geom_if),
      .idle  (geom_idle)
  );

  otf_hitstore u_hitstore (
      .clk  (clk),
      .rst_n(dp_rst_n[LeafHitstore]),
      .geo  (geom_if),
      .hs   (hs_rd_if)
  );

  // Hough array and scan
  otf_hough #(
      .NUM_COLS(NUM_COLS)
  ) u_hough (
      .clk  (clk),
      .rst_n(dp_rst_n[LeafHough]),
      .geo  (geom_if),
      .fill (fill_if),
      .bin  (bin_if),
      .stat (hough_stat),
      .idle (hough_idle)
  );

  otf_scan #(
      .NUM_COLS(NUM_COLS)
  ) u_scan (
      .clk  (clk),
      .rst_n(dp_rst_n[LeafScan]),
      .cfg  (cfg_if),
      .ev   (event_if),
      .bin  (bin_if),
      .hs   (hs_rd_if),
      .fill (fill_if),
      .slot (slot_if),
      .cand (cand_if),
      .stat (scan_stat),
      .idle (scan_idle)
  );

  // Kalman path
  otf_kfsched #(
      .NUM_WORKERS   (NUM_WORKERS),
      .NUM_ENTRIES   (NUM_ENTRIES),
      .NUM_EVENTS    (NUM_EVENTS),
      .WORKER_LATENCY(otf_kf_pkg::KfLatency),
      .NUM_COLS      (NUM_COLS),
      .NUM_ROWS      (NUM_ROWS),
      .FIT_D0        (FIT_D0),
      .HIT_DROP_REFIT(HIT_DROP_REFIT),
      .REFIT_LATENCY (otf_refit_pkg::RefitLatency)
  ) u_kfsched (
      .clk  (clk),
      .rst_n(dp_rst_n[LeafSched]),
      .cfg  (cfg_if),
      .cand (cand_if),
      .kf   (kf_if),
      .track(sched_track_if),
      .refit(refit_if),
      .idle (sched_idle)
  );

  for (genvar worker = 0; worker < NUM_WORKERS; worker++) begin : g_worker
    otf_kfupd #(
        .FIT_D0(FIT_D0)
    ) u_kfupd (
        .clk  (clk),
        .rst_n(dp_rst_n[LeafWorker0+worker]),
        .cfg  (cfg_if),
        .kf   (kf_if[worker])
    );
  end

  // Rows are fixed by the bin word layout
  if (NUM_ROWS != NumRows) begin : g_rows
    $fatal(1, "otf_top: NUM_ROWS must be %0d", NumRows);
  end

  // Refit stage, reset with the scheduler whose entries wait for its commands
  if (HIT_DROP_REFIT) begin : g_refit
    otf_refit #(
        .FIT_D0(FIT_D0)
    ) u_refit (
        .clk      (clk),
        .rst_n    (dp_rst_n[LeafSched]),
        .cfg      (cfg_if),
        .track_in (sched_track_if),
        .track_out(track_if),
        .refit    (refit_if),
        .stat     (refit_stat),
        .idle     (refit_idle)
    );
  end else begin : g_no_refit
    assign refit_if.valid = 1'b0;
    assign refit_if.cmd = '0;
    assign track_if.valid = sched_track_if.valid;
    assign track_if.trk = sched_track_if.trk;
    assign sched_track_if.ready = track_if.ready;
    assign refit_stat = '0;
    assign refit_idle = 1'b1;
  end

  // Select, egress, sideband and the vertex finder
  otf_select #(
      .NUM_COLS(NUM_COLS),
      .NUM_ROWS(NUM_ROWS),
      .FIT_D0  (FIT_D0)
  ) u_select (
      .clk  (clk),
      .rst_n(dp_rst_n[LeafSelect]),
      .cfg  (cfg_if),
      .track(track_if),
      .ret  (retire_if),
      .stat (select_stat)
  );

  otf_egress #(
      .NUM_SLOTS(NumSlots)
  ) u_egress (
      .clk  (clk),
      .rst_n(dp_rst_n[LeafEgress]),
      .slot (slot_if),
      .ret  (retire_if),
      .out  (word_if),
      .stat (egress_stat),
      .idle (egress_idle)
  );

  otf_sideband u_sideband (
      .clk  (clk),
      .rst_n(dp_rst_n[LeafSideband]),
      .cfg  (cfg_if),
      .in   (word_if),
      .out  (pv_word_if),
      .tx   (sb_tx_if),
      .rx   (sb_rx_if),
      .stat (sideband_stat),
      .idle (sideband_idle)
  );

  otf_pvfind u_pvfind (
      .clk       (clk),
      .rst_n     (dp_rst_n[LeafPvfind]),
      .cfg       (cfg_if),
      .in        (pv_word_if),
      .out_tdata (pvfind_tdata),
      .out_tvalid(pvfind_tvalid),
      .out_tlast (pvfind_tlast),
      .out_tready(trk_tready && dp_rst_done),
      .stat      (pvfind_stat),
      .idle      (pvfind_idle)
  );

  // Output handshake follows reset-done
  assign trk_tdata  = pvfind_tdata;
  assign trk_tlast  = pvfind_tlast;
  assign trk_tvalid = pvfind_tvalid && dp_rst_done;

endmodule
