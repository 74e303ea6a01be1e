// Egress formal harness

module otf_egress_formal
  import otf_pkg::*;
#(
    parameter int unsigned NUM_SLOTS  = 8,
    parameter int unsigned CAND_LIMIT = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                        start_valid,
    input event_rec_t                  start_rec,
    input logic                        done_valid,
    input logic       [     SlotW-1:0] done_slot,
    input logic       [CandCountW-1:0] done_count,
    input logic       [   EvFlagW-1:0] done_flags,
    input logic                        ret_valid,
    input retire_t                     ret,
    input logic                        out_tready
);

  localparam logic [EvFlagW-1:0] DoneFlags = EvFlagW'((1 << FlagBinFull) | (1 << FlagCandCap));

  otf_slot_if slot_if ();
  otf_retire_if retire_if ();
  logic [OutW-1:0] out_tdata;
  logic out_tvalid;
  logic out_tlast;
  stat_t stat;
  logic idle;

  logic started_q;
  logic [TagW-1:0] next_tag_q;
  logic [NUM_SLOTS-1:0] live_q;
  logic [NUM_SLOTS-1:0] done_given_q;
  logic [NUM_SLOTS-1:0][CandCountW-1:0] count_q;
  logic [NUM_SLOTS-1:0][CAND_LIMIT-1:0] retired_ids_q;

  logic start_wait_q;
  event_rec_t start_rec_q;
  logic done_wait_q;
  logic [SlotW-1:0] done_slot_q;
  logic [CandCountW-1:0] done_count_q;
  logic [EvFlagW-1:0] done_flags_q;
  logic ret_wait_q;
  retire_t ret_q;

  logic start;
  logic grant;
  logic done;
  logic retire;

  assign slot_if.start_valid = start_valid;
  assign slot_if.start_rec = start_rec;
  assign slot_if.done_valid = done_valid;
  assign slot_if.done_slot = done_slot;
  assign slot_if.done_count = done_count;
  assign slot_if.done_flags = done_flags;
  assign retire_if.valid = ret_valid;
  assign retire_if.ret = ret;

  otf_egress #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot_if),
      .ret       (retire_if),
      .out_tdata (out_tdata),
      .out_tvalid(out_tvalid),
      .out_tlast (out_tlast),
      .out_tready(out_tready),
      .stat      (stat),
      .idle      (idle)
  );

  assign start  = start_valid && slot_if.start_ready;
  assign grant  = start && !slot_if.start_drop;
  assign done   = done_valid && slot_if.done_ready;
  assign retire = ret_valid && retire_if.ready;

  // Reset in the first cycle only
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk) started_q || !rst_n);
  assume property (@(posedge clk) !started_q || rst_n);

  // Track what the scan and select have told each slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_tag_q <= '0;
      live_q <= '0;
      done_given_q <= '0;
    end else begin
      if (start) next_tag_q <= start_rec.tag + 1'b1;
      if (grant) begin
        live_q[slot_if.start_slot] <= 1'b1;
        done_given_q[slot_if.start_slot] <= 1'b0;
      end
      if (done) done_given_q[done_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (done) count_q[done_slot] <= done_count;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (grant && (slot_if.start_slot == SlotW'(s))) begin
        retired_ids_q[s] <= '0;
      end else if (retire && (ret.slot == SlotW'(s))) begin
        retired_ids_q[s][ret.cand] <= 1'b1;
      end
    end
  end

  // Requests seen waiting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_wait_q <= 1'b0;
      done_wait_q  <= 1'b0;
      ret_wait_q   <= 1'b0;
    end else begin
      start_wait_q <= start_valid && !slot_if.start_ready;
      done_wait_q  <= done_valid && !slot_if.done_ready;
      ret_wait_q   <= ret_valid && !retire_if.ready;
    end
  end

  always_ff @(posedge clk) begin
    start_rec_q  <= start_rec;
    done_slot_q  <= done_slot;
    done_count_q <= done_count;
    done_flags_q <= done_flags;
    ret_q        <= ret;
  end

  // Requests hold until taken
  assume property (@(posedge clk) !start_wait_q || (start_valid && (start_rec == start_rec_q)));
  assume property (@(posedge clk) !done_wait_q ||
      (done_valid && (done_slot == done_slot_q) && (done_count == done_count_q) && (done_flags == done_flags_q)));
  assume property (@(posedge clk) !ret_wait_q || (ret_valid && (ret == ret_q)));

  // Tags rise by one or two, ingress flags only
  assume property (@(posedge clk) !start_valid ||
      (start_rec.tag == next_tag_q) || (start_rec.tag == next_tag_q + 1'b1));
  assume property (@(posedge clk) !start_valid ||
      (!start_rec.flags[FlagDropped] && !start_rec.flags[FlagTrailerLost] &&
       !start_rec.flags[FlagBinFull] && !start_rec.flags[FlagCandCap]));

  // One done per granted event, counting every candidate retired so far
  assume property (@(posedge clk) !done_valid ||
      (live_q[done_slot] && !done_given_q[done_slot] && (done_count <= CandCountW'(CAND_LIMIT)) &&
       ((CandCountW'(retired_ids_q[done_slot]) >> done_count) == '0) && ((done_flags & ~DoneFlags) == '0)));
  assume property (@(posedge clk) !(done_valid && ret_valid && (ret.slot == done_slot)) ||
      (CandCountW'(ret.cand) < done_count));

  // One retirement per candidate, in any order, accepted words of the track format
  assume property (@(posedge clk) !ret_valid ||
      (live_q[ret.slot] && (ret.cand < CandIdW'(CAND_LIMIT)) && !retired_ids_q[ret.slot][ret.cand] &&
       (!done_given_q[ret.slot] || (CandCountW'(ret.cand) < count_q[ret.slot]))));
  assume property (@(posedge clk) !ret_valid || !ret.accept ||
      (!ret.word[OutW-1] && (ret.word[OutW-2-:CandIdW] == ret.cand)));

endmodule
