// Hit index checker at the Hough input

module otf_hit_index_checker
  import otf_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic    [NumLayers-1:0] valid,
    input ht_hit_t [NumLayers-1:0] ht,
    input logic                    hbuf,
    input logic                    eoe
);

  logic [MaxHits-1:0] seen_q;
  logic [HitCountW-1:0] next_q;
  logic hbuf_q;

  logic [NumLayers-1:0][HitIdxW-1:0] idx;
  logic [HitCountW-1:0] expect_idx[NumLayers+1];
  logic [NumLayers-1:0] in_order;
  logic [NumLayers-1:0] repeated;
  logic [MaxHits-1:0] seen_next;

  for (genvar l = 0; l < NumLayers; l++) begin : g_idx
    assign idx[l] = ht[l].idx;
  end

  // Walk the valid lanes in order
  always_comb begin
    expect_idx[0] = next_q;
    seen_next = seen_q;
    for (int l = 0; l < NumLayers; l++) begin
      in_order[l] = 1'b1;
      repeated[l] = 1'b0;
      expect_idx[l+1] = expect_idx[l];
      if (valid[l]) begin
        in_order[l] = (HitCountW'(idx[l]) == expect_idx[l]) && (expect_idx[l] < HitCountW'(MaxHits));
        repeated[l] = seen_next[idx[l]];
        seen_next[idx[l]] = 1'b1;
        expect_idx[l+1] = expect_idx[l] + 1'b1;
      end
    end
  end

  // Arm the checks once the reset has reached this unit, because every flop is random before it.
  // The initial value is legal here because the checker never reaches a netlist.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= '0;
      next_q <= '0;
      hbuf_q <= 1'b0;
    end else if (eoe) begin
      seen_q <= '0;
      next_q <= '0;
      hbuf_q <= ~hbuf;
    end else begin
      seen_q <= seen_next;
      next_q <= expect_idx[NumLayers];
    end
  end

  // Every index enters once, in lane order from zero
  a_index_order :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) &in_order)
  else $error("hit index out of order: valid %b idx %h, next %0d", valid, idx, next_q);

  a_index_once :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)~|repeated)
  else $error("hit index entered the Hough array twice: valid %b idx %h", valid, idx);

  // The end-of-event cycle carries no hit
  a_eoe_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) eoe |-> ~|valid)
  else $error("hits in the end-of-event cycle: valid %b", valid);

  // Buffers alternate from event to event
  a_hbuf_alternates :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (|valid || eoe) |-> hbuf == hbuf_q)
  else $error("event on buffer %0d, expected %0d", hbuf, hbuf_q);

  // Count checked events
  c_event_closed :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) eoe && next_q > 0);

endmodule
