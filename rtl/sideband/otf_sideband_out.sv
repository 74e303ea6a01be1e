// Sideband event buffer and output to the vertex finder

module otf_sideband_out
  import otf_pkg::*, otf_sideband_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          buf_we,
    input  logic           [ SbAddrW-1:0] buf_waddr,
    input  sb_buf_t                       buf_wdata,
    input  logic           [  SbPtrW-1:0] wr_ptr,
    input  logic           [  SbSeqW-1:0] taken_seq,
    input  logic                          open_held,
    input  sb_slot_t       [SbEvents-1:0] slots,
    input  logic           [SbEvents-1:0] decided,
    input  sb_record_t     [SbEvents-1:0] records,
    output logic           [  SbPtrW-1:0] rd_ptr,
    output logic           [  SbSeqW-1:0] read_seq,
           otf_word_if.src                out,
    output logic                          removed,
    output logic                          empty
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  logic [SbPtrW-1:0] rd_ptr_q;
  logic [SbSeqW-1:0] read_seq_q;
  logic [SbSlotW-1:0] head_slot;
  logic head_taken;
  logic readable;
  logic issue;
  logic trailer_issue;
  logic rvalid_q;
  logic [SbSlotW-1:0] rslot_q;
  sb_buf_t entry;
  sb_record_t record;
  trailer_word_t trailer;
  logic is_trailer;
  logic remove;
  logic push;
  logic [OutW-1:0] pass_word;

  logic [OutW-1:0] fifo_word_q[FifoDepth];
  logic [FifoDepth-1:0] fifo_bank_q;
  logic [FifoPtrW-1:0] fifo_rd_q;
  logic [FifoPtrW-1:0] fifo_wr_q;
  logic [FifoCountW-1:0] fifo_count_q;
  logic out_free;
  logic load;

  // Read a held event after its decision and an unheld one at once
  assign head_taken = read_seq_q != taken_seq;
  assign head_slot = read_seq_q[SbSlotW-1:0];
  assign readable = head_taken ? (!slots[head_slot].held || decided[head_slot]) : !open_held;

  // Read while the output has credit for the word
  // The word leaving the output register is not counted, so out.ready stays off the read path.
  assign issue = (rd_ptr_q != wr_ptr) && readable &&
      ((fifo_count_q + FifoCountW'(rvalid_q)) < FifoCountW'(FifoDepth));
  assign trailer_issue = issue && head_taken && (rd_ptr_q == slots[head_slot].ptr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_q   <= '0;
      read_seq_q <= '0;
      rvalid_q   <= 1'b0;
    end else begin
      if (issue) rd_ptr_q <= rd_ptr_q + 1'b1;
      if (trailer_issue) read_seq_q <= read_seq_q + 1'b1;
      rvalid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) rslot_q <= head_slot;
  end

  assign rd_ptr   = rd_ptr_q;
  assign read_seq = read_seq_q;

  otf_ram_1r1w #(
      .Depth(SbBufDepth),
      .Width($bits(sb_buf_t))
  ) u_buffer (
      .clk  (clk),
      .we   (buf_we),
      .waddr(buf_waddr),
      .wdata(buf_wdata),
      .re   (issue),
      .raddr(rd_ptr_q[SbAddrW-1:0]),
      .rdata(entry)
  );

  // Drop removed tracks and write the decision into a held event's trailer
  assign record = records[rslot_q];
  assign is_trailer = entry.word[OutW-1];
  assign remove = !is_trailer && entry.held && entry.sent && record.remove[entry.side][entry.index];
  assign push = rvalid_q && !remove;
  assign removed = rvalid_q && remove;

  always_comb begin
    trailer = trailer_word_t'(entry.word);
    if (entry.held) begin
      trailer.track_count = trailer.track_count - record.count;
      trailer.sb_removed = record.count;
      trailer.flags[FlagSbLoMissing] = record.missing[SbSideLo];
      trailer.flags[FlagSbHiMissing] = record.missing[SbSideHi];
    end
    pass_word = is_trailer ? OutW'(trailer) : entry.word;
  end

  // Output FIFO and register
  assign out_free = !out.valid || out.ready;
  assign load = (fifo_count_q != '0) && out_free;

  always_ff @(posedge clk) begin
    if (push) begin
      fifo_word_q[fifo_wr_q] <= pass_word;
      fifo_bank_q[fifo_wr_q] <= entry.bank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_rd_q <= '0;
      fifo_wr_q <= '0;
      fifo_count_q <= '0;
    end else begin
      if (push) fifo_wr_q <= fifo_wr_q + 1'b1;
      if (load) fifo_rd_q <= fifo_rd_q + 1'b1;
      fifo_count_q <= fifo_count_q + FifoCountW'(push) - FifoCountW'(load);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid <= 1'b0;
    end else begin
      if (load) out.valid <= 1'b1;
      else if (out.ready) out.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out.word <= fifo_word_q[fifo_rd_q];
      out.bank <= fifo_bank_q[fifo_rd_q];
    end
  end

  assign empty = !rvalid_q && (fifo_count_q == '0) && !out.valid;

endmodule
