// Scan row sweep and candidate pick

module otf_scan_sweep
  import otf_pkg::*;
  import otf_scan_pkg::*;
#(
    parameter int unsigned NUM_COLS = 32
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      start,
    input  logic                                                      hbuf,
    input  logic        [     SlotW-1:0]                              slot,
    input  logic                                                      bank,
    input  logic        [           2:0]                              majority,
    input  logic                                                      drop,
    output logic                                                      rd_en,
    output logic                                                      rd_buf,
    output logic        [      RowW-1:0]                              rd_row,
    input  logic        [  NUM_COLS-1:0][NumLayers-1:0][BinWordW-1:0] rd_data,
    output logic                                                      clr_en,
    output logic                                                      clr_buf,
    output logic        [      RowW-1:0]                              clr_row,
    output logic                                                      cand_valid,
    output cand_entry_t                                               cand_entry,
    input  logic                                                      cand_pop,
    output logic        [CandCountW-1:0]                              cand_count,
    output logic                                                      cand_cap,
    output logic                                                      done
);

  localparam int unsigned MaskCountW = $clog2(MaskFifoDepth + 1);
  localparam int unsigned CandCountFifoW = $clog2(CandFifoDepth + 1);

  typedef struct packed {
    logic [RowW-1:0] row;
    logic [NUM_COLS-1:0] mask;
  } row_mask_t;

  typedef struct packed {
    logic valid;
    logic pick;
    logic [RowW-1:0] row;
    logic [ColW-1:0] col;
    logic [CandIdW-1:0] cand;
  } read_tag_t;

  // Event progress
  logic active_q;
  logic [RowW:0] sweep_row_q;
  logic [MaskCountW-1:0] mask_reserved_q;
  logic [CandCountFifoW-1:0] cand_reserved_q;
  read_tag_t tag_q[ReadStages];
  logic tags_busy;

  always_comb begin
    tags_busy = 1'b0;
    for (int unsigned s = 0; s < ReadStages; s++) begin
      tags_busy = tags_busy | tag_q[s].valid;
    end
  end

  // Picker over the oldest row mask
  logic mask_valid;
  row_mask_t mask_head;
  logic cur_valid_q;
  logic [RowW-1:0] cur_row_q;
  logic [NUM_COLS-1:0] cur_mask_q;
  logic capped;
  logic [NUM_COLS-1:0] eff_mask;
  logic [NUM_COLS-1:0] pick_onehot;
  logic [NUM_COLS-1:0] rem_mask;
  logic [ColW-1:0] pick_col;
  logic pick_fire;
  logic row_finish;
  logic mask_load;
  logic sweep_fire;

  assign capped = (cand_count == CandCountW'(MaxCands));
  assign eff_mask = capped ? '0 : cur_mask_q;
  assign pick_onehot = eff_mask & (~eff_mask + 1'b1);
  assign rem_mask = eff_mask & ~pick_onehot;
  assign pick_fire = cur_valid_q && (eff_mask != '0) && (cand_reserved_q < CandCountFifoW'(CandFifoDepth));
  assign row_finish = cur_valid_q && ((eff_mask == '0) || (pick_fire && (rem_mask == '0)));
  assign mask_load = (!cur_valid_q || row_finish) && mask_valid;

  always_comb begin
    pick_col = '0;
    for (int unsigned c = 0; c < NUM_COLS; c++) begin
      if (pick_onehot[c]) pick_col = pick_col | ColW'(c);
    end
  end

  // Sweep reads use the port whenever the picker does not
  assign sweep_fire = active_q && (sweep_row_q < (RowW + 1)'(NumRows)) && !pick_fire &&
      (mask_reserved_q < MaskCountW'(MaskFifoDepth));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      sweep_row_q <= '0;
      mask_reserved_q <= '0;
      cand_reserved_q <= '0;
      cur_valid_q <= 1'b0;
      cand_count <= '0;
      cand_cap <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        active_q <= 1'b1;
        sweep_row_q <= '0;
        cand_count <= '0;
        cand_cap <= 1'b0;
      end else if (active_q && (sweep_row_q == (RowW + 1)'(NumRows)) && (mask_reserved_q == '0) &&
                   !cur_valid_q && !tags_busy) begin
        active_q <= 1'b0;
        done <= 1'b1;
      end
      if (sweep_fire) begin
        sweep_row_q <= sweep_row_q + 1'b1;
      end
      mask_reserved_q <= mask_reserved_q + MaskCountW'(sweep_fire) - MaskCountW'(mask_load);
      cand_reserved_q <= cand_reserved_q + CandCountFifoW'(pick_fire) - CandCountFifoW'(cand_pop);
      if (pick_fire) begin
        cand_count <= cand_count + 1'b1;
      end
      if (cur_valid_q && capped && (cur_mask_q != '0)) begin
        cand_cap <= 1'b1;
      end
      if (mask_load) begin
        cur_valid_q <= 1'b1;
      end else if (row_finish) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mask_load) begin
      cur_row_q  <= mask_head.row;
      cur_mask_q <= mask_head.mask;
    end else if (pick_fire) begin
      cur_mask_q <= rem_mask;
    end
  end

  // Read and clear requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_en  <= 1'b0;
      clr_en <= 1'b0;
    end else begin
      rd_en  <= sweep_fire || pick_fire;
      clr_en <= row_finish;
    end
  end

  always_ff @(posedge clk) begin
    rd_buf  <= hbuf;
    rd_row  <= pick_fire ? cur_row_q : sweep_row_q[RowW-1:0];
    clr_buf <= hbuf;
    clr_row <= cur_row_q;
  end

  // Tags follow each read to the row latch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < ReadStages; s++) begin
        tag_q[s].valid <= 1'b0;
      end
    end else begin
      tag_q[0].valid <= sweep_fire || pick_fire;
      for (int unsigned s = 1; s < ReadStages; s++) begin
        tag_q[s].valid <= tag_q[s-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0].pick <= pick_fire;
    tag_q[0].row  <= pick_fire ? cur_row_q : sweep_row_q[RowW-1:0];
    tag_q[0].col  <= pick_col;
    tag_q[0].cand <= cand_count[CandIdW-1:0];
    for (int unsigned s = 1; s < ReadStages; s++) begin
      tag_q[s].pick <= tag_q[s-1].pick;
      tag_q[s].row  <= tag_q[s-1].row;
      tag_q[s].col  <= tag_q[s-1].col;
      tag_q[s].cand <= tag_q[s-1].cand;
    end
  end

  // Row latch
  logic [NUM_COLS-1:0][NumLayers-1:0][BinWordW-1:0] row_q;
  read_tag_t latch_tag;

  always_ff @(posedge clk) begin
    if (tag_q[ReadStages-2].valid) begin
      row_q <= rd_data;
    end
  end

  assign latch_tag = tag_q[ReadStages-1];

  // Majority test per column
  logic [NUM_COLS-1:0] row_mask;

  always_comb begin
    for (int unsigned c = 0; c < NUM_COLS; c++) begin
      logic [2:0] layers;
      layers = '0;
      for (int unsigned l = 0; l < NumLayers; l++) begin
        layers = layers + 3'(row_q[c][l][BinWordW-1-:BinCountW] != '0);
      end
      row_mask[c] = !drop && (layers >= majority);
    end
  end

  // Row masks toward the picker
  row_mask_t mask_push;

  assign mask_push.row  = latch_tag.row;
  assign mask_push.mask = row_mask;

  // The reservation counters bound both queues, so their counts are left open
  /* verilator lint_off PINCONNECTEMPTY */
  otf_scan_fifo #(
      .Depth(MaskFifoDepth),
      .Width($bits(row_mask_t))
  ) u_mask_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (latch_tag.valid && !latch_tag.pick),
      .push_data (mask_push),
      .pop       (mask_load),
      .head_valid(mask_valid),
      .head_data (mask_head),
      .count     ()
  );

  // Candidate bins toward the builder
  cand_entry_t cand_push;

  always_comb begin
    cand_push.slot  = slot;
    cand_push.bank  = bank;
    cand_push.hbuf  = hbuf;
    cand_push.cand  = latch_tag.cand;
    cand_push.col   = latch_tag.col;
    cand_push.row   = latch_tag.row;
    cand_push.words = row_q[latch_tag.col];
  end

  otf_scan_fifo #(
      .Depth(CandFifoDepth),
      .Width($bits(cand_entry_t))
  ) u_cand_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (latch_tag.valid && latch_tag.pick),
      .push_data (cand_push),
      .pop       (cand_pop),
      .head_valid(cand_valid),
      .head_data (cand_entry),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
