// Event and error counters

module otf_cfg_counters (
    input  logic                                         clk,
    input  logic                                         presetn,
    input  otf_pkg::stat_t                               stat,
    input  logic                                         clear,
    input  logic           [otf_cfg_pkg::CounterIdW-1:0] sel_index,
    output logic           [                       31:0] rdata
);
  import otf_pkg::*;
  import otf_cfg_pkg::*;

  localparam int unsigned IncW = $clog2(NumLinks + 1);

  // The bank bits of the event pulses are not counted
  /* verilator lint_off UNUSEDSIGNAL */
  stat_t stat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumCounters-1:0][IncW-1:0] increment;
  logic [NumCounters-1:0][CounterW-1:0] count_q;

  // Register the pulses on entry
  always_ff @(posedge clk) begin
    if (!presetn) begin
      stat_q <= '0;
    end else begin
      stat_q <= stat;
    end
  end

  // Count the links or sides that pulse together
  function automatic logic [IncW-1:0] popcount(input logic [NumLinks-1:0] bits);
    logic [IncW-1:0] sum;
    sum = '0;
    for (int i = 0; i < NumLinks; i++) sum += IncW'(bits[i]);
    return sum;
  endfunction

  // Increment of each counter
  always_comb begin
    increment = '0;
    increment[CntEventsIn] = IncW'(stat_q.event_in);
    increment[CntEventsOut] = IncW'(stat_q.event_out);
    increment[CntEventsDropped] = IncW'(stat_q.event_drop);
    increment[CntWrongLayer] = IncW'(stat_q.wrong_layer);
    increment[CntHitCap] = IncW'(stat_q.hit_cap);
    increment[CntMarkerTimeout] = IncW'(stat_q.marker_timeout);
    increment[CntTagMismatch] = IncW'(stat_q.tag_mismatch);
    increment[CntTagJump] = IncW'(stat_q.tag_jump);
    increment[CntBinFull] = IncW'(stat_q.bin_full);
    increment[CntCandCap] = IncW'(stat_q.cand_cap);
    increment[CntTrailerLost] = IncW'(stat_q.trailer_lost);
    increment[CntSatTracks] = IncW'(stat_q.sat_track);
    increment[CntRefits] = IncW'(stat_q.refit);
    increment[CntRefitRejected] = IncW'(stat_q.refit_reject);
    increment[CntVertices] = IncW'(stat_q.event_vertex);
    increment[CntBadHit] = popcount(stat_q.bad_hit);
    increment[CntStaleMarker] = popcount(stat_q.stale_marker);
    increment[CntSbRemoved] = IncW'(stat_q.sb_removed);
    increment[CntSbMissing] = popcount(NumLinks'(stat_q.sb_missing));
    increment[CntSbRxBad] = popcount(NumLinks'(stat_q.sb_rx_bad));
    increment[CntSbRxLost] = popcount(NumLinks'(stat_q.sb_rx_lost));
    for (int i = 0; i < NumLinks; i++) begin
      increment[CntLinkFull+i]  = IncW'(stat_q.link_full[i]);
      increment[CntBadMarker+i] = IncW'(stat_q.bad_marker[i]);
    end
  end

  // Saturating counters, cleared by software
  for (genvar c = 0; c < NumCounters; c++) begin : g_counter
    logic [CounterW:0] sum;

    assign sum = {1'b0, count_q[c]} + (CounterW + 1)'(increment[c]);

    always_ff @(posedge clk) begin
      if (!presetn || clear) begin
        count_q[c] <= '0;
      end else if (increment[c] != '0) begin
        count_q[c] <= sum[CounterW] ? '1 : sum[CounterW-1:0];
      end
    end
  end

  // Read port
  assign rdata = (32'(sel_index) < NumCounters) ? count_q[sel_index] : '0;

endmodule
