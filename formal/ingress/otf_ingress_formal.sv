// Ingress formal harness

module otf_ingress_formal
  import otf_pkg::*;
#(
    parameter int unsigned NUM_LINKS   = 4,
    parameter int unsigned TIMEOUT_MAX = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_LINKS-1:0][LinkW-1:0] link_tdata,
    input logic [NUM_LINKS-1:0]            link_valid,
    input logic [NUM_LINKS-1:0]            link_tlast,
    input logic                            fill_hold,
    input logic                            fill_ready,
    input logic                            release_valid,
    input logic                            release_buf,
    input logic                            ev_ready
);

  otf_cfg_if cfg_if ();
  otf_lane_if lane_if ();
  otf_event_if ev_if ();
  otf_fill_ctl_if fill_if ();
  stat_t stat;
  logic idle;

  logic [NUM_LINKS-1:0] link_enable;
  logic [15:0] marker_timeout;
  logic [GeomBlocks-1:0][LayerW-1:0] blk_layer;

  logic started_q;
  logic [1:0] busy_q;

  // Hold free initial values for the run
  always_ff @(posedge clk) begin
    link_enable <= link_enable;
    marker_timeout <= marker_timeout;
    blk_layer <= blk_layer;
  end

  // One bank, enabled from reset, with a small marker timeout
  always_comb begin
    cfg_if.enable = 1'b1;
    cfg_if.active_bank = 1'b0;
    cfg_if.blk_layer = blk_layer;
    cfg_if.bank[0] = '0;
    cfg_if.bank[0].link_enable = NumLinks'(link_enable);
    cfg_if.bank[0].marker_timeout = marker_timeout;
    cfg_if.bank[1] = cfg_if.bank[0];
  end

  assume property (@(posedge clk) (link_enable != '0) && (marker_timeout <= 16'(TIMEOUT_MAX)));

  assign fill_if.hold = fill_hold;
  assign fill_if.ready = fill_ready;
  assign fill_if.release_valid = release_valid;
  assign fill_if.release_buf = release_buf;
  assign ev_if.ready = ev_ready;

  otf_ingress #(
      .NUM_LINKS(NUM_LINKS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_tdata(link_tdata),
      .link_valid(link_valid),
      .link_tlast(link_tlast),
      .cfg       (cfg_if),
      .lane      (lane_if),
      .ev        (ev_if),
      .fill      (fill_if),
      .stat      (stat),
      .idle      (idle)
  );

  // Reset in the first cycle only
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk) started_q || !rst_n);
  assume property (@(posedge clk) !started_q || rst_n);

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

endmodule
