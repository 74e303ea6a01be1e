// Failing-track queue and layer feed

module otf_refit_feed
  import otf_pkg::*;
  import otf_refit_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // Failing tracks taken
    input  logic                     push,
    input  refit_rank_t              push_trk,
    output logic                     free,
    // One layer of the oldest track per cycle
    output logic                     issue_valid,
    output logic        [LayerW-1:0] issue_layer,
    output refit_rank_t              issue_trk,
    output logic                     empty
);

  localparam int unsigned CountW = $clog2(RefitQueue + 1);

  logic [RefitQueueW-1:0] wr_ptr_q;
  logic [RefitQueueW-1:0] rd_ptr_q;
  logic [CountW-1:0] unread_q;
  logic [CountW-1:0] held_q;
  logic issue_valid_q;
  logic [LayerW-1:0] layer_q;
  logic last;
  logic read;

  // Read the next track as the last layer of the current one issues
  assign last = issue_valid_q && (layer_q == LayerW'(RefitLayerCycles - 1));
  assign read = (unread_q != '0) && (!issue_valid_q || last);

  // Keep the slot of the track being issued, because the RAM holds its fields on the read port
  assign free = (held_q != CountW'(RefitQueue));

  otf_ram_1r1w #(
      .Depth(RefitQueue),
      .Width($bits(refit_rank_t))
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(wr_ptr_q),
      .wdata(push_trk),
      .re   (read),
      .raddr(rd_ptr_q),
      .rdata(issue_trk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      unread_q <= '0;
      held_q <= '0;
      issue_valid_q <= 1'b0;
      layer_q <= '0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (read) rd_ptr_q <= rd_ptr_q + 1'b1;
      unread_q <= unread_q + CountW'(push) - CountW'(read);
      held_q   <= held_q + CountW'(push) - CountW'(last);

      // Step through the layers of the track read
      if (read) begin
        issue_valid_q <= 1'b1;
        layer_q <= '0;
      end else if (last) begin
        issue_valid_q <= 1'b0;
      end else if (issue_valid_q) begin
        layer_q <= layer_q + 1'b1;
      end
    end
  end

  assign issue_valid = issue_valid_q;
  assign issue_layer = layer_q;
  assign empty = (held_q == '0);

endmodule
