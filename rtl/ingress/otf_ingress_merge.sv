// Ingress link heads, zippers and alignment

module otf_ingress_merge
  import otf_pkg::*;
  import otf_ingress_pkg::*;
#(
    parameter  int unsigned NUM_LINKS = 12,
    localparam int unsigned NumLanes  = NUM_LINKS / 2
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  cfg_enable,
    input  logic                                  cfg_bank,
    input  logic        [NUM_LINKS-1:0]           cfg_mask,
    input  logic        [ TimeoutW-1:0]           cfg_timeout,
    input  logic        [NUM_LINKS-1:0]           head_valid,
    input  fifo_entry_t [NUM_LINKS-1:0]           head,
    input  logic        [NUM_LINKS-1:0]           fifo_empty,
    input  logic        [NUM_LINKS-1:0]           loss_pending,
    output link_mode_e  [NUM_LINKS-1:0]           mode,
    output logic        [NUM_LINKS-1:0]           pop,
    output logic        [NUM_LINKS-1:0]           take,
    output logic        [NUM_LINKS-1:0]           consume,
    output stage_hit_t  [NUM_LINKS-1:0]           hit_fields,
    output logic        [NUM_LINKS-1:0]           parked,
    output logic        [NUM_LINKS-1:0]           marker_ok,
    output logic        [NUM_LINKS-1:0][TagW-1:0] marker_tag,
    output logic        [NUM_LINKS-1:0]           bad_hit,
    output logic        [NUM_LINKS-1:0]           wrong_layer,
    output logic        [NUM_LINKS-1:0]           bad_marker,
    output logic        [NUM_LINKS-1:0]           stale_marker,
    output logic        [ NumLanes-1:0]           stage_valid,
    output stage_hit_t  [ NumLanes-1:0]           stage_hit,
    input  logic        [ NumLanes-1:0]           stage_pop,
    output logic                                  ev_open,
    output logic                                  ev_bank,
    output logic        [     TagW-1:0]           expect_tag,
    output logic                                  close_valid,
    output logic        [     TagW-1:0]           close_tag,
    output logic        [  EvFlagW-1:0]           close_flags,
    output logic        [NUM_LINKS-1:0]           close_late,
    input  logic                                  eoe_done,
    output logic                                  event_in,
    output logic                                  event_in_bank,
    output logic                                  stat_timeout,
    output logic                                  stat_mismatch,
    output logic                                  stat_jump,
    output logic        [NUM_LINKS-1:0]           stat_bad_marker,
    output logic        [NUM_LINKS-1:0]           stat_stale_marker,
    output logic                                  idle
);

  logic expect_hold;
  logic [NUM_LINKS-1:0] avail;
  logic [NUM_LINKS-1:0] done;
  logic [NUM_LINKS-1:0] marker_loss;
  logic [NUM_LINKS-1:0] first_marker;
  logic [NUM_LINKS-1:0] flush_stop;
  logic [NUM_LINKS-1:0] catchup_end;
  logic [NUM_LINKS-1:0] flag_bad_marker;
  logic [NUM_LINKS-1:0] marked;
  logic [NUM_LINKS-1:0] back_in_step;
  logic [NUM_LINKS-1:0] loss_q;
  logic [EvFlagW-1:0] flag_pulse;

  // Link heads
  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link
    otf_ingress_head u_head (
        .mode           (mode[i]),
        .head_valid     (head_valid[i]),
        .head           (head[i]),
        .empty          (fifo_empty[i]),
        .loss_pending   (loss_pending[i]),
        .ev_open        (ev_open),
        .expect_tag     (expect_tag),
        .expect_hold    (expect_hold),
        .take           (take[i]),
        .consume        (consume[i]),
        .pop            (pop[i]),
        .hit_fields     (hit_fields[i]),
        .avail          (avail[i]),
        .done           (done[i]),
        .parked         (parked[i]),
        .marker_ok      (marker_ok[i]),
        .marker_tag     (marker_tag[i]),
        .first_marker   (first_marker[i]),
        .flush_stop     (flush_stop[i]),
        .catchup_end    (catchup_end[i]),
        .bad_hit        (bad_hit[i]),
        .wrong_layer    (wrong_layer[i]),
        .bad_marker     (bad_marker[i]),
        .stale_marker   (stale_marker[i]),
        .flag_bad_marker(flag_bad_marker[i]),
        .marked         (marked[i])
    );

    assign marker_loss[i]  = head[i].loss;

    // A close that removes the marker with the event's tag puts the link back in step
    assign back_in_step[i] = consume[i] && marker_ok[i] && (marker_tag[i] == close_tag);
  end

  // Loss state from a marked beat at the head until the link is back in step
  // A gap can hold any number of markers, so the state is held until the vote proves the link is in step
  // again rather than counted down over events.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loss_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_LINKS; i++) begin
        if (back_in_step[i] || (mode[i] == ModeOff) || (mode[i] == ModeStart) || (mode[i] == ModeWait)) begin
          loss_q[i] <= 1'b0;
        end else if (marked[i]) begin
          loss_q[i] <= 1'b1;
        end
      end
    end
  end

  // Zipper per lane
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    otf_ingress_zipper u_zipper (
        .clk        (clk),
        .rst_n      (rst_n),
        .ev_open    (ev_open),
        .a_avail    (avail[2*l]),
        .a_done     (done[2*l]),
        .a_hit      (hit_fields[2*l]),
        .b_avail    (avail[2*l+1]),
        .b_done     (done[2*l+1]),
        .b_hit      (hit_fields[2*l+1]),
        .take_a     (take[2*l]),
        .take_b     (take[2*l+1]),
        .stage_valid(stage_valid[l]),
        .stage_hit  (stage_hit[l]),
        .stage_pop  (stage_pop[l])
    );
  end

  // Collect flags raised at the link heads
  always_comb begin
    flag_pulse = '0;
    flag_pulse[FlagLinkFull] = ev_open && (|(loss_q | marked));
    flag_pulse[FlagBadMarker] = |flag_bad_marker;
    flag_pulse[FlagWrongLayer] = |wrong_layer;
    flag_pulse[FlagBadHit] = |bad_hit;
  end

  otf_ingress_align #(
      .NUM_LINKS(NUM_LINKS)
  ) u_align (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_bank         (cfg_bank),
      .cfg_mask         (cfg_mask),
      .cfg_timeout      (cfg_timeout),
      .head_valid       (head_valid),
      .fifo_empty       (fifo_empty),
      .parked           (parked),
      .marker_ok        (marker_ok),
      .marker_tag       (marker_tag),
      .marker_loss      (marker_loss),
      .first_marker     (first_marker),
      .flush_stop       (flush_stop),
      .catchup_end      (catchup_end),
      .flag_pulse       (flag_pulse),
      .mode             (mode),
      .ev_open          (ev_open),
      .ev_bank          (ev_bank),
      .expect_tag       (expect_tag),
      .expect_hold      (expect_hold),
      .consume          (consume),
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
      .stat_bad_marker  (stat_bad_marker),
      .stat_stale_marker(stat_stale_marker),
      .idle             (idle)
  );

endmodule
