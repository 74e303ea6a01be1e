// Ingress link FIFO

module otf_ingress_fifo
  import otf_ingress_pkg::*;
#(
    parameter int unsigned LAYER = 0,
    parameter int unsigned DEPTH = FifoDepth
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       clear,
    input  logic        [otf_pkg::GeomBlocks-1:0][otf_pkg::LayerW-1:0] blk_layer,
    input  logic                                                       wr_valid,
    input  logic                                                       wr_last,
    input  logic        [     otf_pkg::LinkW-1:0]                      wr_data,
    output logic                                                       full_drop,
    output logic                                                       empty,
    output logic                                                       loss_pending,
    output logic                                                       head_valid,
    output fifo_entry_t                                                head,
    input  logic                                                       pop
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned PtrW = AddrW + 1;
  localparam int unsigned EntryW = $bits(fifo_entry_t);
  localparam int unsigned CountW = $clog2(HeadDepth + 1);
  localparam int unsigned SlotW = $clog2(HeadDepth);

  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] occupancy;
  logic lost;
  logic pop_q;
  logic write;
  logic room;

  // Reserved bits of a hit beat are dropped
  // verilator lint_off UNUSEDSIGNAL
  otf_pkg::hit_beat_t wr_hit;
  // verilator lint_on UNUSEDSIGNAL
  otf_pkg::marker_beat_t wr_marker;
  logic [PayloadW-1:0] wr_payload;

  logic read;
  logic read_pending;
  logic [EntryW-1:0] ram_rdata;
  fifo_entry_t head_q[HeadDepth];
  logic [CountW-1:0] head_count;
  logic [SlotW-1:0] head_wr;
  logic [SlotW-1:0] head_rd;

  // Check markers and classify hits on the way in, because block owners change only while disabled
  assign wr_hit = otf_pkg::hit_beat_t'(wr_data);
  assign wr_marker = otf_pkg::marker_beat_t'(wr_data);
  assign wr_payload = wr_last ? PayloadW'(marker_word_t
'{
          zero: '0,
          ok:
          (
          wr_marker.btype == otf_pkg::BeatMarker
          ) && (
          wr_marker.tag_n == ~wr_marker.tag
          ) && (
          wr_marker.rsvd == '0
          ),
          tag: wr_marker.tag
      }
      ) : PayloadW'(hit_word_t
'{
          bad: wr_hit.btype != otf_pkg::BeatHit,
          wrong_layer:
          blk_layer[wr_hit.module_id[otf_pkg::ModuleW-1-:otf_pkg::GeomBlockW]]
          !=
          otf_pkg::LayerW
          '(
          LAYER
          ),
          fields: '{module_id: wr_hit.module_id, u: wr_hit.u, v: wr_hit.v, bend: wr_hit.bend}
      }
      );

  // Admit a hit below the reserve, a marker while any entry is free
  assign room = wr_last ? (occupancy < PtrW'(DEPTH)) : (occupancy < PtrW'(DEPTH - FifoReserve));
  assign write = wr_valid && !clear && room;
  assign full_drop = wr_valid && !clear && !room;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr <= '0;
      lost   <= 1'b0;
    end else if (write) begin
      wr_ptr <= wr_ptr + 1'b1;
      lost   <= 1'b0;
    end else if (full_drop) begin
      lost <= 1'b1;
    end
  end

  // Count entries until the head logic takes them, a cycle late on pops to keep the head path short
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      occupancy <= '0;
      pop_q     <= 1'b0;
    end else begin
      occupancy <= occupancy + PtrW'(write) - PtrW'(pop_q);
      pop_q     <= pop;
    end
  end

  otf_ram_1r1w #(
      .Depth(DEPTH),
      .Width(EntryW)
  ) u_ram (
      .clk  (clk),
      .we   (write),
      .waddr(wr_ptr[AddrW-1:0]),
      .wdata({lost, wr_last, wr_payload}),
      .re   (read),
      .raddr(rd_ptr[AddrW-1:0]),
      .rdata(ram_rdata)
  );

  // Prefetch into the head registers from registered state only
  assign read = (rd_ptr != wr_ptr) && ((head_count + CountW'(read_pending)) < CountW'(HeadDepth));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_ptr       <= '0;
      read_pending <= 1'b0;
    end else begin
      rd_ptr       <= rd_ptr + PtrW'(read);
      read_pending <= read;
    end
  end

  // Head registers as a small ring, so a pop moves only a pointer
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_count <= '0;
      head_wr    <= '0;
      head_rd    <= '0;
    end else begin
      head_count <= head_count + CountW'(read_pending) - CountW'(pop);
      if (read_pending) head_wr <= (head_wr == SlotW'(HeadDepth - 1)) ? '0 : head_wr + 1'b1;
      if (pop) head_rd <= (head_rd == SlotW'(HeadDepth - 1)) ? '0 : head_rd + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) head_q[head_wr] <= fifo_entry_t'(ram_rdata);
  end

  assign empty = (occupancy == '0);
  assign loss_pending = lost;
  assign head_valid = (head_count != '0);
  assign head = head_q[head_rd];

endmodule
