// Ingress hit index allocation and event end

module otf_ingress_alloc
  import otf_pkg::*;
  import otf_ingress_pkg::*;
#(
    parameter int unsigned NUM_LANES = 6
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                   [NUM_LANES-1:0] stage_valid,
    input  stage_hit_t             [NUM_LANES-1:0] stage_hit,
    output logic                   [NUM_LANES-1:0] stage_pop,
    input  logic                                   ev_bank,
    input  logic                                   close_valid,
    input  logic                   [     TagW-1:0] close_tag,
    input  logic                   [  EvFlagW-1:0] close_flags,
    input  logic                   [ NumLinks-1:0] close_late,
    output logic                                   eoe_done,
           otf_lane_if.src                         lane,
           otf_event_if.src                        ev,
           otf_fill_ctl_if.ingress                 fill,
    output logic                                   stat_hit_cap,
    output logic                                   idle
);

  localparam int unsigned PosW = $clog2(NUM_LANES + 1);
  localparam int unsigned RecDepth = 2;

  logic fill_ready_q;
  logic fill_hold_q;
  logic [1:0] busy;
  logic hbuf;
  logic go;

  logic [HitCountW-1:0] count;
  logic [HitCountW-1:0] room;
  logic capped;
  logic [NUM_LANES-1:0][PosW-1:0] position;
  logic [NUM_LANES-1:0] accept;
  logic [PosW-1:0] offered;
  logic [PosW-1:0] accepted;
  logic room_low;
  logic cut;
  logic eoe_fire;

  event_rec_t rec_q[RecDepth];
  logic [1:0] rec_count;
  event_rec_t rec_new;
  logic rec_pop;

  // Register the flow control from the Hough array
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_ready_q <= 1'b0;
      fill_hold_q  <= 1'b1;
    end else begin
      fill_ready_q <= fill.ready;
      fill_hold_q  <= fill.hold;
    end
  end

  assign go = fill_ready_q && !fill_hold_q && !busy[hbuf];
  assign stage_pop = go ? stage_valid : '0;

  // Index each staged hit by its position among the valid lanes, from registers only
  always_comb begin
    logic [PosW-1:0] sum;
    sum = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      position[l] = sum;
      sum = sum + PosW'(stage_valid[l]);
    end
  end

  // Compare with the room left only in the low bits once it falls below one cycle of hits
  assign offered  = go ? PosW'($countones(stage_valid)) : '0;
  assign room_low = (room[HitCountW-1:PosW] == '0);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_accept
    assign accept[l] = stage_pop[l] && (!room_low || (position[l] < room[PosW-1:0]));
  end
  assign cut = room_low && (offered > room[PosW-1:0]);
  assign accepted = cut ? room[PosW-1:0] : offered;

  // Close the event once its hits have left and a record slot is free
  assign eoe_fire = close_valid && !eoe_done && go && (stage_valid == '0) && (rec_count < 2'(RecDepth));

  always_ff @(posedge clk) begin
    if (!rst_n || eoe_fire) begin
      count  <= '0;
      room   <= HitCountW'(MaxHits);
      capped <= 1'b0;
    end else begin
      count  <= count + HitCountW'(accepted);
      room   <= room - HitCountW'(accepted);
      capped <= capped || cut;
    end
  end

  // Buffer ownership
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      hbuf <= 1'b0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (eoe_fire && (hbuf == 1'(b))) busy[b] <= 1'b1;
        else if (fill.release_valid && (fill.release_buf == 1'(b))) busy[b] <= 1'b0;
      end
      if (eoe_fire) hbuf <= !hbuf;
    end
  end

  // Lane outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane.valid <= '0;
      lane.eoe   <= 1'b0;
      eoe_done   <= 1'b0;
    end else begin
      lane.valid <= NumLayers'(accept);
      lane.eoe   <= eoe_fire;
      eoe_done   <= eoe_fire;
    end
  end

  always_ff @(posedge clk) begin
    lane.hit  <= '0;
    lane.hbuf <= hbuf;
    lane.bank <= ev_bank;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane.hit[l] <= '{
          module_id: stage_hit[l].module_id,
          u: stage_hit[l].u,
          v: stage_hit[l].v,
          bend: stage_hit[l].bend,
          idx: count[HitIdxW-1:0] + HitIdxW'(position[l])
      };
    end
  end

  // Record queue toward the scan
  always_comb begin
    rec_new = '0;
    rec_new.tag = close_tag;
    rec_new.flags = close_flags;
    rec_new.flags[FlagHitCap] = capped;
    rec_new.late_links = close_late;
    rec_new.hit_count = count;
    rec_new.bank = ev_bank;
    rec_new.hbuf = hbuf;
  end

  assign rec_pop = ev.valid && ev.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_count <= '0;
    end else begin
      rec_count <= rec_count + 2'(eoe_fire) - 2'(rec_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rec_pop) begin
      rec_q[0] <= (eoe_fire && (rec_count == 2'd1)) ? rec_new : rec_q[1];
    end else if (eoe_fire && (rec_count == 2'd0)) begin
      rec_q[0] <= rec_new;
    end
    if (eoe_fire && (rec_count == 2'd1) && !rec_pop) begin
      rec_q[1] <= rec_new;
    end
  end

  assign ev.valid = (rec_count != '0);
  assign ev.rec   = rec_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_hit_cap <= 1'b0;
    end else begin
      stat_hit_cap <= eoe_fire && capped;
    end
  end

  assign idle = (stage_valid == '0) && (lane.valid == '0) && !lane.eoe && (rec_count == '0);

endmodule
