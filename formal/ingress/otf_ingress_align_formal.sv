// Ingress alignment formal harness

module otf_ingress_align_formal
  import otf_pkg::*;
  import otf_ingress_pkg::*;
#(
    parameter int unsigned NUM_LINKS   = 4,
    parameter int unsigned TIMEOUT_MAX = 6
) (
    input logic clk,
    input logic rst_n,

    input logic        [  NUM_LINKS-1:0] head_valid,
    input fifo_entry_t [  NUM_LINKS-1:0] head,
    input logic        [  NUM_LINKS-1:0] fifo_empty,
    input logic        [  NUM_LINKS-1:0] loss_pending,
    input logic        [NUM_LINKS/2-1:0] stage_pop,
    input logic                          eoe_go
);

  localparam int unsigned NumLanes = NUM_LINKS / 2;

  logic [NUM_LINKS-1:0] link_enable;
  logic [TimeoutW-1:0] marker_timeout;
  logic started_q;

  link_mode_e [NUM_LINKS-1:0] mode;
  logic [NUM_LINKS-1:0] pop;
  logic [NUM_LINKS-1:0] take;
  logic [NUM_LINKS-1:0] consume;
  stage_hit_t [NUM_LINKS-1:0] hit_fields;
  logic [NUM_LINKS-1:0] parked;
  logic [NUM_LINKS-1:0] marker_ok;
  logic [NUM_LINKS-1:0][TagW-1:0] marker_tag;
  logic [NUM_LINKS-1:0] bad_hit;
  logic [NUM_LINKS-1:0] wrong_layer;
  logic [NUM_LINKS-1:0] bad_marker;
  logic [NUM_LINKS-1:0] stale_marker;

  logic ev_open;
  logic ev_bank;
  logic [TagW-1:0] expect_tag;
  logic close_valid;
  logic [TagW-1:0] close_tag;
  logic [EvFlagW-1:0] close_flags;
  logic [NUM_LINKS-1:0] close_late;
  logic eoe_done_q;

  logic [NumLanes-1:0] stage_valid;
  stage_hit_t [NumLanes-1:0] stage_hit;

  logic event_in;
  logic event_in_bank;
  logic stat_timeout;
  logic stat_mismatch;
  logic stat_jump;
  logic [NUM_LINKS-1:0] close_bad_marker;
  logic [NUM_LINKS-1:0] close_stale_marker;
  logic merge_idle;

  logic [NUM_LINKS-1:0] held_valid_q;
  fifo_entry_t [NUM_LINKS-1:0] held_q;

  // Hold free initial values for the run
  always_ff @(posedge clk) begin
    link_enable <= link_enable;
    marker_timeout <= marker_timeout;
  end

  assume property (@(posedge clk) (link_enable != '0) && (marker_timeout <= TimeoutW'(TIMEOUT_MAX)));

  // Reset in the first cycle only
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk) started_q || !rst_n);
  assume property (@(posedge clk) !started_q || rst_n);

  // Link heads behave as FIFO heads: a head stays until popped, an empty FIFO has no head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_LINKS; i++) begin
        held_valid_q[i] <= head_valid[i] && !pop[i] && (mode[i] != ModeOff);
      end
    end
    held_q <= head;
  end

  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_fifo
    assume property (@(posedge clk) !held_valid_q[i] || (head_valid[i] && (head[i] == held_q[i])));
    assume property (@(posedge clk) !fifo_empty[i] || !head_valid[i]);
    assume property (@(posedge clk) rst_n || !head_valid[i]);
    assume property (@(posedge clk) (mode[i] != ModeOff) || !head_valid[i]);
  end

  // Pop only staged hits
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    assume property (@(posedge clk) !stage_pop[l] || stage_valid[l]);
  end

  // Shipped heads, zippers and alignment
  otf_ingress_merge #(
      .NUM_LINKS(NUM_LINKS)
  ) u_merge (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (1'b1),
      .cfg_bank         (1'b0),
      .cfg_mask         (link_enable),
      .cfg_timeout      (marker_timeout),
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
      .eoe_done         (eoe_done_q),
      .event_in         (event_in),
      .event_in_bank    (event_in_bank),
      .stat_timeout     (stat_timeout),
      .stat_mismatch    (stat_mismatch),
      .stat_jump        (stat_jump),
      .stat_bad_marker  (close_bad_marker),
      .stat_stale_marker(close_stale_marker),
      .idle             (merge_idle)
  );

  // The end of event follows the close once the lanes have drained
  always_ff @(posedge clk) begin
    if (!rst_n) eoe_done_q <= 1'b0;
    else eoe_done_q <= close_valid && !eoe_done_q && eoe_go && (stage_valid == '0);
  end

  // Alignment properties, the accounting ones are left to the unit harness
  otf_ingress_props #(
      .NUM_LINKS   (NUM_LINKS),
      .SHADOW_DEPTH(2)
  ) u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_valid ('0),
      .link_tlast ('0),
      .link_tdata ('0),
      .mode       (mode),
      .full_drop  ('0),
      .head_valid (head_valid),
      .head       (head),
      .pop        (pop),
      .take       (take),
      .consume    (consume),
      .parked     (parked),
      .marker_ok  (marker_ok),
      .marker_tag (marker_tag),
      .hit_fields (hit_fields),
      .bad_hit    (bad_hit),
      .expect_tag (expect_tag),
      .cfg_timeout(marker_timeout),
      .ev_open    (ev_open),
      .close_valid(close_valid),
      .close_flags(close_flags),
      .close_late (close_late),
      .eoe_done   (eoe_done_q),
      .lane_valid ('0),
      .lane_hit   ('0),
      .lane_hbuf  (1'b0),
      .lane_eoe   (1'b0),
      .ev_valid   (1'b0),
      .ev_ready   (1'b0),
      .ev_rec     ('0),
      .stat       ('0)
  );

endmodule
