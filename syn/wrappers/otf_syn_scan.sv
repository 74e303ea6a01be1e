// Scan synthesis wrapper

module otf_syn_scan
  import otf_pkg::*;
#(
    parameter int unsigned NUM_COLS = NumCols
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic       [           1:0][          2:0]               cfg_majority,
    input  logic                                                     ev_valid,
    output logic                                                     ev_ready,
    input  event_rec_t                                               ev_rec,
    input  logic                                                     bin_fill_done,
    input  logic                                                     bin_fill_buf,
    input  logic                                                     bin_fill_bin_full,
    output logic                                                     bin_rd_en,
    output logic                                                     bin_rd_buf,
    output logic       [      RowW-1:0]                              bin_rd_row,
    input  logic       [  NUM_COLS-1:0][NumLayers-1:0][BinWordW-1:0] bin_rd_data,
    output logic                                                     bin_clr_en,
    output logic                                                     bin_clr_buf,
    output logic       [      RowW-1:0]                              bin_clr_row,
    output logic       [NumHsBanks-1:0]                              hs_en,
    output logic                                                     hs_hbuf,
    output logic       [NumHsBanks-1:0][  HsAddrW-1:0]               hs_addr,
    input  logic       [NumHsBanks-1:0][  HsWordW-1:0]               hs_data,
    output logic                                                     fill_release_valid,
    output logic                                                     fill_release_buf,
    output logic                                                     slot_start_valid,
    input  logic                                                     slot_start_ready,
    output event_rec_t                                               slot_start_rec,
    input  logic                                                     slot_start_drop,
    input  logic       [     SlotW-1:0]                              slot_start_slot,
    output logic                                                     slot_done_valid,
    input  logic                                                     slot_done_ready,
    output logic       [     SlotW-1:0]                              slot_done_slot,
    output logic       [CandCountW-1:0]                              slot_done_count,
    output logic       [   EvFlagW-1:0]                              slot_done_flags,
    output logic                                                     cand_valid,
    input  logic                                                     cand_ready,
    output cand_beat_t                                               cand_beat,
    output stat_t                                                    stat,
    output logic                                                     idle
);

  otf_cfg_if cfg_if ();
  otf_event_if ev_if ();
  otf_bin_if #(.NumCols(NUM_COLS)) bin_if ();
  otf_hs_rd_if hs_if ();
  otf_fill_ctl_if fill_if ();
  otf_slot_if slot_if ();
  otf_cand_if cand_if ();

  // Configuration fields read by the unit, the rest tied off
  assign cfg_if.enable = 1'b0;
  assign cfg_if.active_bank = 1'b0;
  assign cfg_if.blk_layer = '0;
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      cfg_if.bank[b] = '0;
      cfg_if.bank[b].majority = cfg_majority[b];
    end
  end

  // Event records in
  assign ev_if.valid = ev_valid;
  assign ev_if.rec = ev_rec;
  assign ev_ready = ev_if.ready;

  // Bin readout and clear
  assign bin_if.fill_done = bin_fill_done;
  assign bin_if.fill_buf = bin_fill_buf;
  assign bin_if.fill_bin_full = bin_fill_bin_full;
  assign bin_if.rd_data = bin_rd_data;
  assign bin_rd_en = bin_if.rd_en;
  assign bin_rd_buf = bin_if.rd_buf;
  assign bin_rd_row = bin_if.rd_row;
  assign bin_clr_en = bin_if.clr_en;
  assign bin_clr_buf = bin_if.clr_buf;
  assign bin_clr_row = bin_if.clr_row;

  // Hitstore reads
  assign hs_en = hs_if.en;
  assign hs_hbuf = hs_if.hbuf;
  assign hs_addr = hs_if.addr;
  assign hs_if.data = hs_data;

  // Buffer release
  assign fill_if.hold = 1'b0;
  assign fill_if.ready = 1'b0;
  assign fill_release_valid = fill_if.release_valid;
  assign fill_release_buf = fill_if.release_buf;

  // Event slots
  assign slot_start_valid = slot_if.start_valid;
  assign slot_start_rec = slot_if.start_rec;
  assign slot_if.start_ready = slot_start_ready;
  assign slot_if.start_drop = slot_start_drop;
  assign slot_if.start_slot = slot_start_slot;
  assign slot_done_valid = slot_if.done_valid;
  assign slot_done_slot = slot_if.done_slot;
  assign slot_done_count = slot_if.done_count;
  assign slot_done_flags = slot_if.done_flags;
  assign slot_if.done_ready = slot_done_ready;

  // Candidates out
  assign cand_valid = cand_if.valid;
  assign cand_beat = cand_if.beat;
  assign cand_if.ready = cand_ready;

  otf_scan #(
      .NUM_COLS(NUM_COLS)
  ) u_scan (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_if),
      .ev   (ev_if),
      .bin  (bin_if),
      .hs   (hs_if),
      .fill (fill_if),
      .slot (slot_if),
      .cand (cand_if),
      .stat (stat),
      .idle (idle)
  );

endmodule
