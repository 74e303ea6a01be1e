// Ingress hit allocation formal harness

module otf_ingress_alloc_formal
  import otf_pkg::*;
  import otf_ingress_pkg::*;
#(
    parameter int unsigned NUM_LINKS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic       [NUM_LINKS/2-1:0] stage_valid,
    input stage_hit_t [NUM_LINKS/2-1:0] stage_hit,
    input logic                         close_valid,
    input logic       [       TagW-1:0] close_tag,
    input logic       [    EvFlagW-1:0] close_flags,
    input logic                         fill_hold,
    input logic                         fill_ready,
    input logic                         release_valid,
    input logic                         release_buf,
    input logic                         ev_ready
);

  localparam int unsigned NumLanes = NUM_LINKS / 2;

  otf_lane_if lane_if ();
  otf_event_if ev_if ();
  otf_fill_ctl_if fill_if ();

  logic [NumLanes-1:0] stage_pop;
  logic eoe_done;
  logic stat_hit_cap;
  logic alloc_idle;
  logic started_q;
  logic [1:0] busy_q;
  logic [NumLanes-1:0] stage_wait_q;
  stage_hit_t [NumLanes-1:0] stage_hit_q;
  logic close_wait_q;
  logic eoe_done_q;
  logic [NUM_LINKS-1:0] take;
  logic [NumLanes-1:0] pop_q;

  assign fill_if.hold = fill_hold;
  assign fill_if.ready = fill_ready;
  assign fill_if.release_valid = release_valid;
  assign fill_if.release_buf = release_buf;
  assign ev_if.ready = ev_ready;

  otf_ingress_alloc #(
      .NUM_LANES(NumLanes)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .stage_valid (stage_valid),
      .stage_hit   (stage_hit),
      .stage_pop   (stage_pop),
      .ev_bank     (1'b0),
      .close_valid (close_valid),
      .close_tag   (close_tag),
      .close_flags (close_flags),
      .close_late  ('0),
      .eoe_done    (eoe_done),
      .lane        (lane_if),
      .ev          (ev_if),
      .fill        (fill_if),
      .stat_hit_cap(stat_hit_cap),
      .idle        (alloc_idle)
  );

  // Reset in the first cycle only
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk) started_q || !rst_n);
  assume property (@(posedge clk) !started_q || rst_n);

  // Staged hits wait until popped, and the close holds until its end of event
  // A popped hit is counted as taken in the cycle in which it is issued, because this harness lets the
  // staging run on through the end of event, which the zipper never does.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_wait_q <= '0;
      close_wait_q <= 1'b0;
      eoe_done_q <= 1'b0;
      pop_q <= '0;
    end else begin
      pop_q <= stage_pop;
      stage_wait_q <= stage_valid & ~stage_pop;
      close_wait_q <= close_valid && !eoe_done;
      eoe_done_q <= eoe_done;
    end
    stage_hit_q <= stage_hit;
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_stage
    assume property (@(posedge clk) !stage_wait_q[l] || (stage_valid[l] && (stage_hit[l] == stage_hit_q[l])));
    assign take[2*l]   = pop_q[l];
    assign take[2*l+1] = 1'b0;
  end

  assume property (@(posedge clk) !close_wait_q || close_valid);
  assume property (@(posedge clk) rst_n || !close_valid);
  assume property (@(posedge clk) !eoe_done_q || !close_valid);

  // The scan releases only a buffer that holds an event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (lane_if.eoe && (lane_if.hbuf == 1'(b))) busy_q[b] <= 1'b1;
        else if (release_valid && (release_buf == 1'(b))) busy_q[b] <= 1'b0;
      end
    end
  end

  assume property (@(posedge clk) !release_valid || busy_q[release_buf]);

  // Accounting properties, the link ones are left to the other harnesses
  otf_ingress_props #(
      .NUM_LINKS   (NUM_LINKS),
      .SHADOW_DEPTH(2)
  ) u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_valid ('0),
      .link_tlast ('0),
      .link_tdata ('0),
      .mode       ('0),
      .full_drop  ('0),
      .head_valid ('0),
      .head       ('0),
      .pop        ('0),
      .take       (take),
      .consume    ('0),
      .parked     ('0),
      .marker_ok  ('0),
      .marker_tag ('0),
      .hit_fields ('0),
      .bad_hit    ('0),
      .expect_tag ('0),
      .cfg_timeout('0),
      .ev_open    (1'b0),
      .close_valid(1'b0),
      .close_flags('0),
      .close_late ('0),
      .eoe_done   (1'b0),
      .lane_valid (lane_if.valid),
      .lane_hit   (lane_if.hit),
      .lane_hbuf  (lane_if.hbuf),
      .lane_eoe   (lane_if.eoe),
      .ev_valid   (ev_if.valid),
      .ev_ready   (ev_if.ready),
      .ev_rec     (ev_if.rec),
      .stat       ('0)
  );

endmodule
