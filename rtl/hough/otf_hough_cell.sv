// Hough column cell

module otf_hough_cell
  import otf_pkg::*;
  import otf_hough_pkg::*;
#(
    parameter int unsigned Col = 0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       advance,
    input  logic                       in_valid,
    input  lane_entry_t                in_entry,
    output logic                       out_valid,
    output lane_entry_t                out_entry,
    input  wipe_t                      wipe,
    input  bin_rd_t                    rd,
    output logic        [BinWordW-1:0] rd_data,
    output logic                       nearly_full,
    output logic        [ NumBufs-1:0] busy,
    output logic        [ NumBufs-1:0] bin_full,
    output logic                       cell_idle
);

  localparam logic [ColW-1:0] ColIdx = ColW'(Col);

  // Hit stage
  logic hit_valid_q;
  lane_entry_t hit_q;
  logic signed [HtPhiW-1:0] step_ext;
  logic signed [HtPhiW-1:0] right_edge;
  logic in_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_valid_q <= 1'b0;
    end else if (advance) begin
      hit_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      hit_q <= in_entry;
    end
  end

  assign step_ext = HtPhiW'(hit_q.ht.step);
  assign right_edge = hit_q.ht.phit + step_ext;
  // Column 0 always meets the lower bound and column 31 the upper one
  /* verilator lint_off UNSIGNED */
  /* verilator lint_off CMPCONST */
  assign in_window = hit_q.ht.win_valid && (hit_q.ht.col_lo <= ColIdx) && (ColIdx <= hit_q.ht.col_hi);
  /* verilator lint_on CMPCONST */
  /* verilator lint_on UNSIGNED */

  // Pass the right edge on as the next column's left edge
  always_comb begin
    out_valid = hit_valid_q;
    out_entry = hit_q;
    out_entry.ht.phit = right_edge;
  end

  // Mark stage
  logic mark_valid_q;
  logic signed [EdgeRowW-1:0] left_row_q;
  logic signed [EdgeRowW-1:0] right_row_q;
  logic step_neg_q;
  logic [HitIdxW-1:0] mark_idx_q;
  logic mark_hbuf_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
    end else begin
      mark_valid_q <= advance && hit_valid_q && !hit_q.eoe && in_window;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      left_row_q  <= hit_q.ht.phit[HtPhiW-1:HtFracW];
      right_row_q <= right_edge[HtPhiW-1:HtFracW];
      step_neg_q  <= hit_q.ht.step[HtStepW-1];
      mark_idx_q  <= hit_q.ht.idx;
      mark_hbuf_q <= hit_q.hbuf;
    end
  end

  // Order the two rows and drop rows outside the array
  logic signed [EdgeRowW-1:0] lo_row;
  logic signed [EdgeRowW-1:0] hi_row;
  logic lo_ok;
  logic hi_ok;
  logic [1:0] push_count;
  mark_t push_first;
  mark_t push_second;

  assign lo_row = step_neg_q ? right_row_q : left_row_q;
  assign hi_row = step_neg_q ? left_row_q : right_row_q;
  assign lo_ok = mark_valid_q && (lo_row[EdgeRowW-1:RowW] == '0);
  assign hi_ok = mark_valid_q && (hi_row[EdgeRowW-1:RowW] == '0) && (hi_row != lo_row);
  assign push_count = {1'b0, lo_ok} + {1'b0, hi_ok};

  always_comb begin
    push_second.row  = hi_row[RowW-1:0];
    push_second.idx  = mark_idx_q;
    push_second.hbuf = mark_hbuf_q;
    push_first       = push_second;
    if (lo_ok) begin
      push_first.row = lo_row[RowW-1:0];
    end
  end

  // Write queue
  mark_t queue_q[WriteQueueDepth];
  mark_t queue_d[WriteQueueDepth];
  logic [WriteQueueCountW-1:0] queue_count_q;
  logic [WriteQueueCountW-1:0] queue_count_d;
  logic [WriteQueueCountW-1:0] queue_base;
  logic pop;
  mark_t head;

  assign pop = (queue_count_q != '0);
  assign head = queue_q[0];
  assign queue_base = queue_count_q - WriteQueueCountW'(pop);
  assign queue_count_d = queue_base + WriteQueueCountW'(push_count);

  always_comb begin
    for (int unsigned i = 0; i < WriteQueueDepth; i++) begin
      if (pop && (i + 1 < WriteQueueDepth)) begin
        queue_d[i] = queue_q[i+1];
      end else begin
        queue_d[i] = queue_q[i];
      end
      if ((push_count != 2'd0) && (WriteQueueCountW'(i) == queue_base)) begin
        queue_d[i] = push_first;
      end else if ((push_count == 2'd2) && (WriteQueueCountW'(i) == queue_base + 1'b1)) begin
        queue_d[i] = push_second;
      end
    end
  end

  always_ff @(posedge clk) begin
    queue_q <= queue_d;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      nearly_full   <= 1'b0;
    end else begin
      queue_count_q <= queue_count_d;
      nearly_full   <= (queue_count_d >= WriteQueueCountW'(WriteQueueStall));
    end
  end

  // Read, register, modify and write
  logic s1_valid_q;
  logic s2_valid_q;
  mark_t s1_q;
  mark_t s2_q;
  logic [NumBufs-1:0][BinWordW-1:0] ram_rdata;
  bin_word_t read_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= pop;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_q <= head;
    s2_q <= s1_q;
    read_word_q <= ram_rdata[s1_q.hbuf];
  end

  // Forward the two previous writes, matching buffer and row
  logic w1_valid_q;
  logic w2_valid_q;
  bin_addr_t w1_q;
  bin_addr_t w2_q;
  bin_word_t w1_word_q;
  bin_word_t w2_word_q;
  logic w1_hit;
  logic w2_hit;
  bin_word_t old_word;
  bin_word_t new_word;
  logic word_full;
  logic fill_we;

  assign w1_hit = w1_valid_q && (w1_q.hbuf == s2_q.hbuf) && (w1_q.row == s2_q.row);
  assign w2_hit = w2_valid_q && (w2_q.hbuf == s2_q.hbuf) && (w2_q.row == s2_q.row);

  always_comb begin
    if (w1_hit) begin
      old_word = w1_word_q;
    end else if (w2_hit) begin
      old_word = w2_word_q;
    end else begin
      old_word = read_word_q;
    end
  end

  assign word_full = (old_word.count >= BinCountW'(BinHits));
  assign fill_we   = s2_valid_q && !word_full;

  always_comb begin
    new_word = old_word;
    new_word.idx[old_word.count[1:0]] = s2_q.idx;
    new_word.count = old_word.count + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
    end else begin
      w1_valid_q <= fill_we;
      w2_valid_q <= w1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    w1_q.hbuf <= s2_q.hbuf;
    w1_q.row <= s2_q.row;
    w2_q <= w1_q;
    w1_word_q <= new_word;
    w2_word_q <= w1_word_q;
  end

  // Bin memories, one per buffer
  logic rd_hbuf_q;

  for (genvar b = 0; b < NumBufs; b++) begin : g_buf
    logic fill_re;
    logic scan_re;
    logic wipe_we;
    logic mark_we;
    logic ram_re;
    logic ram_we;
    logic [RowW-1:0] ram_raddr;
    logic [RowW-1:0] ram_waddr;
    logic [BinWordW-1:0] ram_wdata;

    assign fill_re = pop && (head.hbuf == 1'(b));
    assign scan_re = rd.en && (rd.hbuf == 1'(b));
    assign ram_re = fill_re || scan_re;
    assign ram_raddr = scan_re ? rd.row : head.row;

    assign wipe_we = wipe.en && (wipe.all || (wipe.hbuf == 1'(b)));
    assign mark_we = fill_we && (s2_q.hbuf == 1'(b));
    assign ram_we = wipe_we || mark_we;
    assign ram_waddr = wipe_we ? wipe.row : s2_q.row;
    assign ram_wdata = wipe_we ? '0 : new_word;

    otf_ram_1r1w #(
        .Depth(NumRows),
        .Width(BinWordW)
    ) u_bins (
        .clk  (clk),
        .we   (ram_we),
        .waddr(ram_waddr),
        .wdata(ram_wdata),
        .re   (ram_re),
        .raddr(ram_raddr),
        .rdata(ram_rdata[b])
    );
  end

  // Readout
  always_ff @(posedge clk) begin
    if (rd.en) begin
      rd_hbuf_q <= rd.hbuf;
    end
  end

  assign rd_data = ram_rdata[rd_hbuf_q];

  // Pending writes per buffer
  logic [NumBufs-1:0] busy_d;

  always_comb begin
    busy_d = '0;
    if (mark_valid_q) busy_d[mark_hbuf_q] = 1'b1;
    for (int unsigned i = 0; i < WriteQueueDepth; i++) begin
      if (WriteQueueCountW'(i) < queue_count_q) busy_d[queue_q[i].hbuf] = 1'b1;
    end
    if (s1_valid_q) busy_d[s1_q.hbuf] = 1'b1;
    if (s2_valid_q) busy_d[s2_q.hbuf] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= '0;
      bin_full  <= '0;
      cell_idle <= 1'b1;
    end else begin
      busy <= busy_d;
      bin_full <= '0;
      if (s2_valid_q && word_full) begin
        bin_full[s2_q.hbuf] <= 1'b1;
      end
      cell_idle <= !hit_valid_q && (busy_d == '0);
    end
  end

endmodule
