// Geometry unit

module otf_geom
  import otf_pkg::*;
  import otf_geom_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
           otf_cfg_if.unit    cfg,
           otf_geotab_if.geom geotab,
           otf_lane_if.dst    lane,
           otf_geom_if.src    geo,
    output logic              idle
);

  logic [NumLayers-1:0] in_valid;
  lane_hit_t [NumLayers-1:0] in_hit;
  logic [NumLayers-1:0][ModuleW-1:0] in_module;
  logic in_bank;
  logic in_hbuf;
  logic in_eoe;

  geom_bank_t [1:0] bank_cfg;
  geom_entry_t [NumLayers-1:0] entry;
  logic [NumLayers-1:0] lane_busy;
  logic [1:0] token_out;
  logic token_busy;

  // Register the lane inputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= '0;
      in_eoe   <= 1'b0;
    end else begin
      in_valid <= lane.valid;
      in_eoe   <= lane.eoe;
    end
  end

  always_ff @(posedge clk) begin
    in_hit  <= lane.hit;
    in_bank <= lane.bank;
    in_hbuf <= lane.hbuf;
  end

  // Take the geometry settings of both banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_cfg[b] = '{
            sector_phi: cfg.bank[b].sector_phi,
            ref_radius: cfg.bank[b].ref_radius,
            phi_row_scale: cfg.bank[b].phi_row_scale,
            col_step_scale: cfg.bank[b].col_step_scale,
            bend_tol: cfg.bank[b].bend_tol
        };
  end

  // Read the module table
  for (genvar l = 0; l < NumLayers; l++) begin : g_module
    assign in_module[l] = in_hit[l].module_id;
  end

  otf_geom_table u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .blk_layer  (cfg.blk_layer),
      .lane_valid (in_valid),
      .lane_module(in_module),
      .tab_req    (geotab.req),
      .tab_we     (geotab.we),
      .tab_addr   (geotab.addr),
      .tab_wdata  (geotab.wdata),
      .tab_rvalid (geotab.rvalid),
      .tab_rdata  (geotab.rdata),
      .entry      (entry)
  );

  // Convert each lane
  for (genvar l = 0; l < NumLayers; l++) begin : g_lane
    otf_geom_lane u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .bank_cfg (bank_cfg),
        .in_valid (in_valid[l]),
        .in_u     (in_hit[l].u),
        .in_v     (in_hit[l].v),
        .in_bend  (in_hit[l].bend),
        .in_idx   (in_hit[l].idx),
        .in_bank  (in_bank),
        .entry    (entry[l]),
        .out_valid(geo.valid[l]),
        .out_idx  (geo.idx[l]),
        .out_pos  (geo.pos[l]),
        .out_ht   (geo.ht[l]),
        .busy     (lane_busy[l])
    );
  end

  // Carry the end-of-event token and its buffer
  otf_geom_valid_pipe #(
      .Width(1),
      .Depth(GeomLatency - 1)
  ) u_eoe_pipe (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (in_eoe),
      .out  (token_out[0]),
      .busy (token_busy)
  );

  otf_geom_delay #(
      .Width(1),
      .Depth(GeomLatency - 1)
  ) u_hbuf_delay (
      .clk(clk),
      .in (in_hbuf),
      .out(token_out[1])
  );

  assign geo.eoe = token_out[0];
  assign geo.hbuf = token_out[1];

  assign idle = !(|in_valid) && !in_eoe && !(|lane_busy) && !token_busy;

endmodule
