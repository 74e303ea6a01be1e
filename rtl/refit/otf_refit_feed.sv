// Failing-track queue and layer feed

module otf_refit_feed
  import otf_pkg::*;
  import otf_refit_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // Failing tracks taken, and written in the next cycle
    input  logic                     reserve,
    input  logic                     push,
    input  refit_rank_t              push_trk,
    output logic                     free,
    // One layer of the oldest track per cycle
    output logic                     issue_valid,
    output logic        [LayerW-1:0] issue_layer,
    output refit_rank_t              issue_trk,
    output logic                     empty
);

  logic [LayerW-1:0] layer_q;
  logic last;

  // Release the track as its last layer issues, so the RAM holds its fields on the read port until then
  assign last = (layer_q == LayerW'(RefitLayerCycles - 1));

  otf_refit_queue #(
      .DEPTH     (RefitQueue),
      .WIDTH     ($bits(refit_rank_t)),
      .COUNT_SENT(1'b1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .reserve  (reserve),
      .push     (push),
      .push_trk (push_trk),
      .free     (free),
      .out_valid(issue_valid),
      .out_ready(last),
      .out_trk  (issue_trk),
      .empty    (empty)
  );

  // Step through the layers of the track being issued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layer_q <= '0;
    end else if (issue_valid) begin
      layer_q <= last ? '0 : layer_q + 1'b1;
    end
  end

  assign issue_layer = layer_q;

endmodule
