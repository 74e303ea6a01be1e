// Track slots between the refit input and select

module otf_refit_queue
  import otf_pkg::*;
  import otf_refit_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // Tracks taken
    input  logic                    in_take,
    input  track_t                  in_trk,
    output logic                    in_free,
    output logic   [RefitSlotW-1:0] in_slot,
    // Decisions in track order
    input  logic                    decide,
    input  logic                    decide_keep,
    input  logic   [RefitSlotW-1:0] decide_slot,
    // Forwarded tracks
    output logic                    out_valid,
    input  logic                    out_ready,
    output track_t                  out_trk,
    output logic                    empty
);

  localparam int unsigned CountW = $clog2(RefitSlots + 1);

  logic [RefitSlots-1:0] busy_q;
  logic [RefitSlotW-1:0] wr_slot_q;
  logic [RefitSlotW-1:0] kept_q[RefitSlots];
  logic [RefitSlotW-1:0] kept_rd_q;
  logic [RefitSlotW-1:0] kept_wr_q;
  logic [CountW-1:0] kept_count_q;
  logic out_valid_q;
  logic [RefitSlotW-1:0] out_slot_q;
  logic read;
  logic sent;

  // Take the next slot in turn once it is free
  assign in_free = !busy_q[wr_slot_q];
  assign in_slot = wr_slot_q;

  // Read the oldest kept track when the output register is free or leaving
  assign sent = out_valid_q && out_ready;
  assign read = (kept_count_q != '0) && (!out_valid_q || out_ready);

  otf_ram_1r1w #(
      .Depth(RefitSlots),
      .Width($bits(track_t))
  ) u_ram (
      .clk  (clk),
      .we   (in_take),
      .waddr(wr_slot_q),
      .wdata(in_trk),
      .re   (read),
      .raddr(kept_q[kept_rd_q]),
      .rdata(out_trk)
  );

  // Queue of kept slots in track order
  always_ff @(posedge clk) begin
    if (decide && decide_keep) kept_q[kept_wr_q] <= decide_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_rd_q <= '0;
      kept_wr_q <= '0;
      kept_count_q <= '0;
    end else begin
      if (decide && decide_keep) kept_wr_q <= kept_wr_q + 1'b1;
      if (read) kept_rd_q <= kept_rd_q + 1'b1;
      kept_count_q <= kept_count_q + CountW'(decide && decide_keep) - CountW'(read);
    end
  end

  // Slot ownership and the output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      wr_slot_q <= '0;
      out_valid_q <= 1'b0;
      out_slot_q <= '0;
    end else begin
      if (in_take) begin
        busy_q[wr_slot_q] <= 1'b1;
        wr_slot_q <= wr_slot_q + 1'b1;
      end
      if (decide && !decide_keep) busy_q[decide_slot] <= 1'b0;
      if (sent) busy_q[out_slot_q] <= 1'b0;
      if (read) begin
        out_valid_q <= 1'b1;
        out_slot_q  <= kept_q[kept_rd_q];
      end else if (sent) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign out_valid = out_valid_q;
  assign empty = (busy_q == '0);

endmodule
