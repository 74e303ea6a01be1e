// Egress synthesis wrapper

module otf_syn_egress
  import otf_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = NumSlots
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        slot_start_valid,
    output logic                        slot_start_ready,
    input  event_rec_t                  slot_start_rec,
    output logic                        slot_start_drop,
    output logic       [     SlotW-1:0] slot_start_slot,
    input  logic                        slot_done_valid,
    output logic                        slot_done_ready,
    input  logic       [     SlotW-1:0] slot_done_slot,
    input  logic       [CandCountW-1:0] slot_done_count,
    input  logic       [   EvFlagW-1:0] slot_done_flags,
    input  logic                        ret_valid,
    output logic                        ret_ready,
    input  retire_t                     ret_ret,
    output logic                        out_valid,
    output logic       [      OutW-1:0] out_word,
    output logic                        out_bank,
    input  logic                        out_ready,
    output stat_t                       stat,
    output logic                        idle
);

  otf_slot_if slot_if ();
  otf_retire_if ret_if ();
  otf_word_if out_if ();

  // Event slots
  assign slot_if.start_valid = slot_start_valid;
  assign slot_if.start_rec = slot_start_rec;
  assign slot_if.done_valid = slot_done_valid;
  assign slot_if.done_slot = slot_done_slot;
  assign slot_if.done_count = slot_done_count;
  assign slot_if.done_flags = slot_done_flags;
  assign slot_start_ready = slot_if.start_ready;
  assign slot_start_drop = slot_if.start_drop;
  assign slot_start_slot = slot_if.start_slot;
  assign slot_done_ready = slot_if.done_ready;

  // Retirements in
  assign ret_if.valid = ret_valid;
  assign ret_if.ret = ret_ret;
  assign ret_ready = ret_if.ready;

  // Words out
  assign out_valid = out_if.valid;
  assign out_word = out_if.word;
  assign out_bank = out_if.bank;
  assign out_if.ready = out_ready;

  otf_egress #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_egress (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot_if),
      .ret  (ret_if),
      .out  (out_if),
      .stat (stat),
      .idle (idle)
  );

endmodule
