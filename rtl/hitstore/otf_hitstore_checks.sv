// Hitstore checks

module otf_hitstore_checks (
    input logic clk,
    input logic rst_n,
    input logic [otf_pkg::NumHsBanks-1:0] wr_en_q,
    input logic wr_buf_q,
    input logic [otf_pkg::NumHsBanks-1:0] rd_en_q,
    input logic rd_buf_q,
    input logic [otf_pkg::NumLayers-1:0] geo_valid,
    input logic [otf_pkg::NumLayers-1:0][otf_pkg::HitIdxW-1:0] geo_idx
);
  import otf_pkg::*;

  localparam int unsigned BankSelW = $clog2(NumHsBanks);

  // Lanes of one cycle write distinct banks
  for (genvar a = 0; a < NumLayers; a++) begin : g_lane_a
    for (genvar b = a + 1; b < NumLayers; b++) begin : g_lane_b
      assert property (@(posedge clk) disable iff (!rst_n)
          !(geo_valid[a] && geo_valid[b] && (geo_idx[a][BankSelW-1:0] == geo_idx[b][BankSelW-1:0])))
      else $error("hitstore: two lanes write bank %0d in one cycle", geo_idx[a][BankSelW-1:0]);
    end
  end

  // The scan never reads the buffer being filled
  assert property (@(posedge clk) disable iff (!rst_n)
      !((|wr_en_q) && (|rd_en_q) && (wr_buf_q == rd_buf_q)))
  else $error("hitstore: read and write of one buffer in one cycle");

  // Bank writes only after a hit taken outside reset
  // The check is not disabled by reset, so that it sees a write during reset. It is armed by the first edge
  // with rst_n low, because the registers hold start-up values before that.
  logic armed_q;
  logic [NumHsBanks-1:0] hit_taken_q;

  // Arm on the first reset edge
  always @(posedge clk) begin
    if (rst_n === 1'b0) armed_q <= 1'b1;
    for (int unsigned bank = 0; bank < NumHsBanks; bank++) begin
      hit_taken_q[bank] <= 1'b0;
      for (int unsigned lane = 0; lane < NumLayers; lane++) begin
        if ((rst_n === 1'b1) && (geo_valid[lane] === 1'b1) &&
            (geo_idx[lane][BankSelW-1:0] == BankSelW'(bank))) begin
          hit_taken_q[bank] <= 1'b1;
        end
      end
    end
  end

  initial begin
    armed_q = 1'b0;
    hit_taken_q = '0;
  end

  for (genvar bank = 0; bank < NumHsBanks; bank++) begin : g_write_bank
    assert property (@(posedge clk) !armed_q || !wr_en_q[bank] || hit_taken_q[bank])
    else $error("hitstore: bank %0d written without a hit taken in the cycle before, outside reset", bank);
  end

endmodule

bind otf_hitstore otf_hitstore_checks u_checks (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_en_q  (wr_en_q),
    .wr_buf_q (wr_buf_q),
    .rd_en_q  (rd_en_q),
    .rd_buf_q (rd_buf_q),
    .geo_valid(geo.valid),
    .geo_idx  (geo.idx)
);
