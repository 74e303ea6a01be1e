// Scan definitions

package otf_scan_pkg;
  import otf_pkg::*;

  // Queue depths
  localparam int unsigned MaskFifoDepth = 8;
  localparam int unsigned CandFifoDepth = 8;
  localparam int unsigned BeatFifoDepth = 6;
  localparam int unsigned FinishFifoDepth = 2;

  // Bin read to row latch: request register, two cycles of readout, latch
  localparam int unsigned ReadStages = BinRdLatency + 2;

  localparam int unsigned HitSlots = MaxCandHits;
  localparam int unsigned BeatsMax = MaxCandHits / CandBeatHits;
  localparam int unsigned HitSlotW = $clog2(HitSlots + 1);
  localparam int unsigned BankW = $clog2(NumHsBanks);

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic bank;
    logic hbuf;
    logic [CandIdW-1:0] cand;
    logic [ColW-1:0] col;
    logic [RowW-1:0] row;
    bin_word_t [NumLayers-1:0] words;
  } cand_entry_t;

  // Swept event waiting for its last beat
  typedef struct packed {
    logic hbuf;
    logic drop;
    logic [SlotW-1:0] slot;
    logic [CandCountW-1:0] count;
    logic [EvFlagW-1:0] flags;
  } finish_t;

  typedef struct packed {
    logic [LayerW-1:0]  layer;
    logic [HitIdxW-1:0] idx;
  } hit_ref_t;

  // Beat waiting for its hitstore reads
  typedef struct packed {
    logic header;
    logic last;
    logic hbuf;
    cand_hdr_t hdr;
    logic [CandBeatHits-1:0] used;
    hit_ref_t [CandBeatHits-1:0] hits;
    logic [CandBeatHits-1:0][CandBeatHits-1:0] conflict;
  } beat_slot_t;

  // One cycle of hitstore reads for the current and the next beat
  typedef struct packed {
    logic push;
    logic shift;
    logic header;
    logic last;
    cand_hdr_t hdr;
    logic [CandBeatHits-1:0] hit_valid;
    logic [CandBeatHits-1:0] issued;
    hit_ref_t [CandBeatHits-1:0] hits;
    logic [CandBeatHits-1:0] issued_nxt;
    logic [CandBeatHits-1:0][BankW-1:0] nxt_bank;
  } beat_part_t;

endpackage
