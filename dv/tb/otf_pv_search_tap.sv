// Trailers in the vertex search

module otf_pv_search_tap
  import otf_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            in_valid,
    input logic            in_ready,
    input logic [OutW-1:0] in_word,
    input logic            out_valid,
    input logic            out_ready,
    input logic            out_last,
    input logic [OutW-1:0] out_data
);

  trailer_word_t   trailer;
  logic            searching;
  logic            reset_seen;
  logic            entered;
  int unsigned     age;
  logic [TagW-1:0] trailer_tag_q;

  trailer_word_t   leaving;

  longint                   started_q;
  logic          [TagW-1:0] started_tag_q;

  assign trailer = trailer_word_t'(in_word);
  assign leaving = trailer_word_t'(out_data);

  initial begin
    tb_top_pkg::pv_search_tapped = 1'b1;
    tb_top_pkg::pv_resets_in_search = 0;
    tb_top_pkg::pv_held_cycles = 0;
    searching = 1'b0;
    reset_seen = 1'b0;
    entered = 1'b0;
    age = 0;
    started_q = 0;
    started_tag_q = '0;
  end

  // Pass the taken trailers on to the testbench's trigger
  always_comb begin
    tb_top_pkg::pv_searches_started = started_q;
    tb_top_pkg::pv_search_tag = 8'(started_tag_q);
  end

  // Count the resets that fall while a sent event's trailer is within its search latency, and the
  // cycles in which such a trailer is in the unit with the output held off
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!reset_seen && entered) begin
        $display("otf_pv_search_tap: rst_n %0d cycles after the trailer of tag %02h entered the search, %s",
                 age + 1, trailer_tag_q, searching ? "still in the unit" : "which has left");
        if (searching && age + 1 < PvSearchLatency) begin
          tb_top_pkg::pv_resets_in_search++;
          if (!tb_top_pkg::pv_resets_by_tag.exists(trailer_tag_q))
            tb_top_pkg::pv_resets_by_tag[trailer_tag_q] = 0;
          tb_top_pkg::pv_resets_by_tag[trailer_tag_q]++;
        end
      end
      reset_seen <= 1'b1;
      searching <= 1'b0;
      entered <= 1'b0;
    end else begin
      reset_seen <= 1'b0;
      age <= age + 1;
      if (searching && !out_ready) begin
        tb_top_pkg::pv_held_cycles++;
        if (!tb_top_pkg::pv_held_by_tag.exists(trailer_tag_q))
          tb_top_pkg::pv_held_by_tag[trailer_tag_q] = 0;
        tb_top_pkg::pv_held_by_tag[trailer_tag_q]++;
      end
      if (out_valid && out_ready && out_last && leaving.tag == trailer_tag_q && searching) begin
        searching <= 1'b0;
        if (age + 1 < PvSearchLatency)
          $error("otf_pv_search_tap: trailer of tag %02h left %0d cycles after it was taken, %0d expected",
                 trailer_tag_q, age + 1, PvSearchLatency);
      end
      if (in_valid && in_ready && trailer.is_trailer && !trailer.flags[FlagDropped]) begin
        searching <= 1'b1;
        entered <= 1'b1;
        trailer_tag_q <= trailer.tag;
        age <= 0;
        started_q <= started_q + 1;
        started_tag_q <= trailer.tag;
      end
    end
  end

endmodule

bind otf_pvfind otf_pv_search_tap u_pv_search_tap (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in.valid),
    .in_ready (in.ready),
    .in_word  (in.word),
    .out_valid(out_tvalid),
    .out_ready(out_tready),
    .out_last (out_tlast),
    .out_data (out_tdata)
);
