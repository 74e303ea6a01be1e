// Hough array checks

module otf_hough_checks
  import otf_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic    [NumLayers-1:0] geo_valid,
    input ht_hit_t [NumLayers-1:0] geo_ht,
    input logic                    geo_eoe,
    input logic                    init,
    input logic                    fill_done,
    input logic                    fill_buf,
    input logic                    fill_ready,
    input logic                    rd_en,
    input logic                    clr_en
);

  localparam int signed StepLimit = (1 << HtFracW) - 1;

  // End-of-event cycles carry no hit
  assert property (@(posedge clk) disable iff (!rst_n) geo_eoe |-> (geo_valid == '0))
  else $error("eoe together with a lane hit");

  // The readout port is idle until the clear after reset is done
  assert property (@(posedge clk) disable iff (!rst_n) init |-> !(rd_en || clr_en))
  else $error("scan access during the reset clear");

  // No hit before ready
  assert property (@(posedge clk) disable iff (!rst_n) !fill_ready |-> (geo_valid == '0))
  else $error("hit before ready");

  // Completions alternate between the buffers
  logic expect_buf_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_buf_q <= 1'b0;
    end else if (fill_done) begin
      expect_buf_q <= !expect_buf_q;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> (fill_buf == expect_buf_q))
  else $error("fill_done out of order");

  // Step bound of every hit in its window
  for (genvar l = 0; l < NumLayers; l++) begin : g_lane
    int step;

    assign step = int'(geo_ht[l].step);

    assert property (@(posedge clk) disable iff (!rst_n)
        (geo_valid[l] && geo_ht[l].win_valid) |-> ((step <= StepLimit) && (step >= -StepLimit)))
    else $error("phiT step of one row or more on lane %0d", l);
  end

  // Every hit index enters a lane once per event, and the indices are 0..n-1
  logic [MaxHits-1:0] seen_q;
  int unsigned seen_count_q;
  int unsigned seen_max_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= '0;
      seen_count_q <= 0;
      seen_max_q <= 0;
    end else if (geo_eoe) begin
      assert (seen_count_q == 0 || seen_max_q + 1 == seen_count_q)
      else $error("hit indices of the event are not 0..%0d", seen_count_q - 1);
      seen_q <= '0;
      seen_count_q <= 0;
      seen_max_q <= 0;
    end else begin
      automatic logic [MaxHits-1:0] seen = seen_q;
      automatic int unsigned count = seen_count_q;
      automatic int unsigned max_idx = seen_max_q;
      for (int unsigned l = 0; l < NumLayers; l++) begin
        if (geo_valid[l]) begin
          assert (!seen[geo_ht[l].idx])
          else $error("hit index %0d entered twice", geo_ht[l].idx);
          seen[geo_ht[l].idx] = 1'b1;
          count++;
          if (32'(geo_ht[l].idx) > max_idx) max_idx = 32'(geo_ht[l].idx);
        end
      end
      seen_q <= seen;
      seen_count_q <= count;
      seen_max_q <= max_idx;
    end
  end

endmodule

bind otf_hough otf_hough_checks u_checks (
    .clk       (clk),
    .rst_n     (rst_n),
    .geo_valid (geo.valid),
    .geo_ht    (geo.ht),
    .geo_eoe   (geo.eoe),
    .init      (init_q),
    .fill_done (bin.fill_done),
    .fill_buf  (bin.fill_buf),
    .fill_ready(fill.ready),
    .rd_en     (bin.rd_en),
    .clr_en    (bin.clr_en)
);
