// Event slots between the scan and egress

interface otf_slot_if;
  import otf_pkg::*;

  logic start_valid;
  logic start_ready;
  event_rec_t start_rec;
  logic start_drop;
  logic [SlotW-1:0] start_slot;

  logic done_valid;
  logic done_ready;
  logic [SlotW-1:0] done_slot;
  logic [CandCountW-1:0] done_count;
  logic [EvFlagW-1:0] done_flags;

  modport scan(output start_valid, start_rec, done_valid, done_slot, done_count, done_flags, input start_ready, start_drop, start_slot, done_ready);
  modport egress(input start_valid, start_rec, done_valid, done_slot, done_count, done_flags, output start_ready, start_drop, start_slot, done_ready);
endinterface
