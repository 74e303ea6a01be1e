// Egress event order queue

module otf_egress_queue #(
    parameter int unsigned NUM_SLOTS = 8,
    parameter int unsigned NUM_DROP_RECORDS = 9,
    localparam int unsigned SlotIdW = $clog2(NUM_SLOTS)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         push_slot,
    input  logic [          SlotIdW-1:0] push_slot_id,
    input  logic                         push_drop,
    input  logic [    otf_pkg::TagW-1:0] push_tag,
    input  logic                         push_bank,
    input  logic [ otf_pkg::EvFlagW-1:0] push_flags,
    input  logic [otf_pkg::NumLinks-1:0] push_late_links,
    output logic                         push_lost,
    input  logic                         pop,
    output logic                         head_valid,
    output logic                         head_is_drop,
    output logic [          SlotIdW-1:0] head_slot,
    output logic [    otf_pkg::TagW-1:0] head_tag,
    output logic [    otf_pkg::TagW-1:0] head_last_index,
    output logic                         head_bank,
    output logic [ otf_pkg::EvFlagW-1:0] head_flags,
    output logic [otf_pkg::NumLinks-1:0] head_late_links,
    output logic                         empty
);
  import otf_pkg::*;

  localparam int unsigned Depth = NUM_SLOTS + NUM_DROP_RECORDS;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned DropCountW = $clog2(NUM_DROP_RECORDS + 1);

  // Last index before the one that fills a drop record
  localparam logic [TagW-1:0] CloseIndex = {{(TagW - 1) {1'b1}}, 1'b0};

  typedef struct packed {
    logic is_drop;
    logic [SlotIdW-1:0] slot;
    logic [TagW-1:0] tag;
    logic [TagW-1:0] last_index;
    logic bank;
    logic [EvFlagW-1:0] flags;
    logic [NumLinks-1:0] late_links;
  } entry_t;

  entry_t entry_q[Depth];
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] tail_ptr_q;
  logic [CountW-1:0] count;
  logic [DropCountW-1:0] drop_count_q;

  logic tail_open_q;
  logic [TagW-1:0] tail_next_tag_q;
  logic tail_bank_q;
  logic extend;
  logic new_record;
  logic push;
  logic pop_drop;

  // Extend the tail record or start a new one
  // An event is dropped only while every slot event is queued, so the tail record is never the head.
  assign extend = push_drop && !empty && tail_open_q &&
      (push_tag == tail_next_tag_q) && (push_bank == tail_bank_q);
  assign new_record = push_drop && !extend && (drop_count_q != DropCountW'(NUM_DROP_RECORDS));
  assign push_lost = push_drop && !extend && !new_record;
  assign push = push_slot || new_record;
  assign pop_drop = pop && entry_q[rd_ptr].is_drop;

  // Store entries
  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[wr_ptr].is_drop <= push_drop;
      entry_q[wr_ptr].slot <= push_slot_id;
      entry_q[wr_ptr].tag <= push_tag;
      entry_q[wr_ptr].last_index <= '0;
      entry_q[wr_ptr].bank <= push_bank;
      entry_q[wr_ptr].flags <= push_flags;
      entry_q[wr_ptr].late_links <= push_late_links;
    end
    if (extend) begin
      entry_q[tail_ptr_q].last_index <= entry_q[tail_ptr_q].last_index + 1'b1;
      entry_q[tail_ptr_q].flags <= entry_q[tail_ptr_q].flags | push_flags;
      entry_q[tail_ptr_q].late_links <= entry_q[tail_ptr_q].late_links | push_late_links;
    end
  end

  // Keep the tail's extension test ready in registers
  // A record stops taking events at 2^TagW, so the last index never wraps.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_open_q <= 1'b0;
    end else if (push) begin
      tail_open_q <= push_drop;
    end else if (extend) begin
      tail_open_q <= (entry_q[tail_ptr_q].last_index != CloseIndex);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      tail_ptr_q <= wr_ptr;
      tail_next_tag_q <= push_tag + 1'b1;
      tail_bank_q <= push_bank;
    end else if (extend) begin
      tail_next_tag_q <= tail_next_tag_q + 1'b1;
    end
  end

  // Pointers and counts
  otf_fifo_ptr #(
      .DEPTH(Depth)
  ) u_ptr (
      .clk   (clk),
      .rst_n (rst_n),
      .push  (push),
      .pop   (pop),
      .wr_ptr(wr_ptr),
      .rd_ptr(rd_ptr),
      .count (count),
      .empty (empty)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count_q <= '0;
    end else begin
      drop_count_q <= drop_count_q + DropCountW'(new_record) - DropCountW'(pop_drop);
    end
  end

  // Head of the queue
  assign head_valid = !empty;
  assign head_is_drop = entry_q[rd_ptr].is_drop;
  assign head_slot = entry_q[rd_ptr].slot;
  assign head_tag = entry_q[rd_ptr].tag;
  assign head_last_index = entry_q[rd_ptr].last_index;
  assign head_bank = entry_q[rd_ptr].bank;
  assign head_flags = entry_q[rd_ptr].flags;
  assign head_late_links = entry_q[rd_ptr].late_links;

endmodule
