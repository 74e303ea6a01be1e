// Ingress: link FIFOs, alignment and lanes

module otf_ingress
  import otf_pkg::*;
  import otf_ingress_pkg::*;
#(
    parameter int unsigned NUM_LINKS  = 12,
    parameter int unsigned FIFO_DEPTH = FifoDepth
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                   [NUM_LINKS-1:0][LinkW-1:0] link_tdata,
    input  logic                   [NUM_LINKS-1:0]            link_valid,
    input  logic                   [NUM_LINKS-1:0]            link_tlast,
           otf_cfg_if.unit                                    cfg,
           otf_lane_if.src                                    lane,
           otf_event_if.src                                   ev,
           otf_fill_ctl_if.ingress                            fill,
    output stat_t                                             stat,
    output logic                                              idle
);

  localparam int unsigned NumLanes = NUM_LINKS / 2;
  localparam int unsigned PendingW = 16;
  localparam int unsigned WrongW = $clog2(NUM_LINKS + 1);

  // Configuration of the active bank
  logic cfg_enable;
  logic cfg_bank;
  logic [NUM_LINKS-1:0] cfg_mask;
  logic [TimeoutW-1:0] cfg_timeout;
  logic [GeomBlocks-1:0][LayerW-1:0] blk_layer_q;

  link_mode_e [NUM_LINKS-1:0] mode;
  logic [NUM_LINKS-1:0] full_drop;
  logic [NUM_LINKS-1:0] fifo_empty;
  logic [NUM_LINKS-1:0] loss_pending;
  logic [NUM_LINKS-1:0] head_valid;
  fifo_entry_t [NUM_LINKS-1:0] head;
  logic [NUM_LINKS-1:0] pop;
  logic [NUM_LINKS-1:0] take;
  logic [NUM_LINKS-1:0] consume;
  logic [NUM_LINKS-1:0] parked;
  logic [NUM_LINKS-1:0] bad_hit;
  logic [NUM_LINKS-1:0] wrong_layer;
  logic [NUM_LINKS-1:0] bad_marker;
  logic [NUM_LINKS-1:0] stale_marker;

  // Kept as nets of this module because the bound property checker reads them
  /* verilator lint_off UNUSEDSIGNAL */
  stage_hit_t [NUM_LINKS-1:0] hit_fields;
  logic [NUM_LINKS-1:0] marker_ok;
  logic [NUM_LINKS-1:0][TagW-1:0] marker_tag;
  logic [TagW-1:0] expect_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  logic ev_open;
  logic ev_bank;
  logic close_valid;
  logic [TagW-1:0] close_tag;
  logic [EvFlagW-1:0] close_flags;
  logic [NUM_LINKS-1:0] close_late;
  logic eoe_done;

  logic [NumLanes-1:0] stage_valid;
  stage_hit_t [NumLanes-1:0] stage_hit;
  logic [NumLanes-1:0] stage_pop;

  logic event_in;
  logic event_in_bank;
  logic stat_timeout;
  logic stat_mismatch;
  logic stat_jump;
  logic stat_hit_cap;
  logic [NUM_LINKS-1:0] close_bad_marker;
  logic [NUM_LINKS-1:0] close_stale_marker;
  logic [NUM_LINKS-1:0] wrong_q;
  logic [WrongW-1:0] wrong_count;
  logic [PendingW-1:0] wrong_pending;
  stat_t stat_q;
  stat_t stat_out;
  logic merge_idle;
  logic alloc_idle;

  // The active bank is read directly because otf_cfg copies a bank and flips to it at one edge
  assign cfg_enable = cfg.enable;
  assign cfg_bank = cfg.active_bank;
  assign cfg_mask = cfg.bank[cfg.active_bank].link_enable[NUM_LINKS-1:0];
  assign cfg_timeout = cfg.bank[cfg.active_bank].marker_timeout;

  // Block owners change only while disabled and idle
  always_ff @(posedge clk) begin
    blk_layer_q <= cfg.blk_layer;
  end

  // Link FIFOs
  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link
    otf_ingress_fifo #(
        .LAYER(i / 2),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .clk         (clk),
        .blk_layer   (blk_layer_q),
        .rst_n       (rst_n),
        .clear       (mode[i] == ModeOff),
        .wr_valid    (link_valid[i]),
        .wr_last     (link_tlast[i]),
        .wr_data     (link_tdata[i]),
        .full_drop   (full_drop[i]),
        .empty       (fifo_empty[i]),
        .loss_pending(loss_pending[i]),
        .head_valid  (head_valid[i]),
        .head        (head[i]),
        .pop         (pop[i])
    );
  end

  // Heads, zippers and alignment
  otf_ingress_merge #(
      .NUM_LINKS(NUM_LINKS)
  ) u_merge (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_bank         (cfg_bank),
      .cfg_mask         (cfg_mask),
      .cfg_timeout      (cfg_timeout),
      .head_valid       (head_valid),
      .head             (head),
      .fifo_empty       (fifo_empty),
      .loss_pending     (loss_pending),
      .mode             (mode),
      .pop              (pop),
      .take             (take),
      .consume          (consume),
      .hit_fields       (hit_fields),
      .parked           (parked),
      .marker_ok        (marker_ok),
      .marker_tag       (marker_tag),
      .bad_hit          (bad_hit),
      .wrong_layer      (wrong_layer),
      .bad_marker       (bad_marker),
      .stale_marker     (stale_marker),
      .stage_valid      (stage_valid),
      .stage_hit        (stage_hit),
      .stage_pop        (stage_pop),
      .ev_open          (ev_open),
      .ev_bank          (ev_bank),
      .expect_tag       (expect_tag),
      .close_valid      (close_valid),
      .close_tag        (close_tag),
      .close_flags      (close_flags),
      .close_late       (close_late),
      .eoe_done         (eoe_done),
      .event_in         (event_in),
      .event_in_bank    (event_in_bank),
      .stat_timeout     (stat_timeout),
      .stat_mismatch    (stat_mismatch),
      .stat_jump        (stat_jump),
      .stat_bad_marker  (close_bad_marker),
      .stat_stale_marker(close_stale_marker),
      .idle             (merge_idle)
  );

  otf_ingress_alloc #(
      .NUM_LANES(NumLanes)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .stage_valid (stage_valid),
      .stage_hit   (stage_hit),
      .stage_pop   (stage_pop),
      .ev_bank     (ev_bank),
      .close_valid (close_valid),
      .close_tag   (close_tag),
      .close_flags (close_flags),
      .close_late  (NumLinks'(close_late)),
      .eoe_done    (eoe_done),
      .lane        (lane),
      .ev          (ev),
      .fill        (fill),
      .stat_hit_cap(stat_hit_cap),
      .idle        (alloc_idle)
  );

  // Wrong-layer hits pulse one per cycle, counted over two register stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrong_q       <= '0;
      wrong_count   <= '0;
      wrong_pending <= '0;
    end else begin
      wrong_q       <= wrong_layer;
      wrong_count   <= WrongW'($countones(wrong_q));
      wrong_pending <= wrong_pending + PendingW'(wrong_count) - PendingW'(wrong_pending != '0);
    end
  end

  // Counter pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else begin
      stat_q <= '0;
      stat_q.link_full <= NumLinks'(full_drop);
      stat_q.bad_hit <= NumLinks'(bad_hit);
      stat_q.bad_marker <= NumLinks'(bad_marker | close_bad_marker);
      stat_q.stale_marker <= NumLinks'(stale_marker | close_stale_marker);
      stat_q.wrong_layer <= (wrong_pending != '0);
      stat_q.hit_cap <= stat_hit_cap;
      stat_q.marker_timeout <= stat_timeout;
      stat_q.tag_mismatch <= stat_mismatch;
      stat_q.tag_jump <= stat_jump;
    end
  end

  // Opened events are reported in the cycle after the bank is sampled
  always_comb begin
    stat_out = stat_q;
    stat_out.event_in = event_in;
    stat_out.event_in_bank = event_in_bank;
  end

  assign stat = stat_out;

  assign idle = merge_idle && alloc_idle;

endmodule
