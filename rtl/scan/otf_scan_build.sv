// Scan candidate builder

module otf_scan_build
  import otf_pkg::*;
  import otf_scan_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             cand_valid,
    input  cand_entry_t      cand_entry,
    output logic             cand_pop,
           otf_hs_rd_if.scan hs,
           otf_cand_if.src   cand,
    output logic             build_idle
);

  localparam int unsigned BeatCountW = $clog2(BeatFifoDepth + 1);
  localparam int unsigned HsStages = HsRdLatency + 1;

  // Prepare: per-layer counts and list offsets
  logic prep_valid_q;
  cand_entry_t prep_q;
  logic [NumLayers-1:0][HitSlotW-1:0] prep_offset_q;
  logic [HitSlotW-1:0] prep_total_q;
  logic prep_ready;

  logic list_valid_q;
  logic list_ready;

  assign prep_ready = !prep_valid_q || list_ready;
  assign cand_pop   = cand_valid && prep_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_valid_q <= 1'b0;
    end else if (prep_ready) begin
      prep_valid_q <= cand_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_pop) begin
      automatic logic [HitSlotW-1:0] offset = '0;
      prep_q <= cand_entry;
      for (int unsigned l = 0; l < NumLayers; l++) begin
        prep_offset_q[l] <= offset;
        offset = offset + HitSlotW'(cand_entry.words[l].count);
      end
      prep_total_q <= offset;
    end
  end

  // Compact the six bin lists into one hit list
  cand_hdr_t list_hdr_q;
  logic list_hbuf_q;
  hit_ref_t [HitSlots-1:0] list_q;
  logic [HitSlots-1:0] list_used_q;
  logic [1:0] list_last_beat_q;
  logic list_take;

  assign list_ready = !list_valid_q || list_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_valid_q <= 1'b0;
    end else if (list_ready) begin
      list_valid_q <= prep_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (prep_valid_q && list_ready) begin
      automatic hit_ref_t [HitSlots-1:0] hits = '0;
      for (int unsigned l = 0; l < NumLayers; l++) begin
        for (int unsigned j = 0; j < BinHits; j++) begin
          if (j < 32'(prep_q.words[l].count)) begin
            hits[32'(prep_offset_q[l])+j].layer = LayerW'(l);
            hits[32'(prep_offset_q[l])+j].idx   = prep_q.words[l].idx[j];
          end
        end
      end
      list_q <= hits;
      for (int unsigned k = 0; k < HitSlots; k++) begin
        list_used_q[k] <= (k < 32'(prep_total_q));
      end
      list_last_beat_q <= 2'((32'(prep_total_q) - 1) / CandBeatHits);
      list_hdr_q.slot  <= prep_q.slot;
      list_hdr_q.cand  <= prep_q.cand;
      list_hdr_q.col   <= prep_q.col;
      list_hdr_q.row   <= prep_q.row;
      for (int unsigned l = 0; l < NumLayers; l++) begin
        list_hdr_q.counts[l] <= prep_q.words[l].count;
      end
      list_hdr_q.bank <= prep_q.bank;
      list_hbuf_q <= prep_q.hbuf;
    end
  end

  // Bank conflicts within each beat, earlier slot first
  logic [BeatsMax-1:0][CandBeatHits-1:0][CandBeatHits-1:0] list_conflict;

  always_comb begin
    list_conflict = '0;
    for (int unsigned b = 0; b < BeatsMax; b++) begin
      for (int unsigned k = 0; k < CandBeatHits; k++) begin
        for (int unsigned i = 0; i < k; i++) begin
          list_conflict[b][k][i] =
              (list_q[b*CandBeatHits+i].idx[BankW-1:0] == list_q[b*CandBeatHits+k].idx[BankW-1:0]);
        end
      end
    end
  end

  // Split the list into beats, the first one carrying the header
  logic [1:0] split_beat_q;
  logic split_take;
  logic split_last;
  beat_slot_t split_slot;

  assign split_last = (split_beat_q == list_last_beat_q);
  assign list_take  = split_take && split_last;

  always_comb begin
    split_slot.header = (split_beat_q == '0);
    split_slot.last = split_last;
    split_slot.hbuf = list_hbuf_q;
    split_slot.hdr = list_hdr_q;
    split_slot.used = list_used_q[32'(split_beat_q)*CandBeatHits+:CandBeatHits];
    split_slot.hits = list_q[32'(split_beat_q)*CandBeatHits+:CandBeatHits];
    split_slot.conflict = list_conflict[split_beat_q];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_beat_q <= '0;
    end else if (split_take) begin
      split_beat_q <= split_last ? '0 : split_beat_q + 1'b1;
    end
  end

  // Current and next beat: reads of the next one fill the banks the current one leaves free
  logic cur_valid_q;
  beat_slot_t cur_q;
  logic [CandBeatHits-1:0] cur_remain_q;
  logic nxt_valid_q;
  beat_slot_t nxt_q;
  logic [CandBeatHits-1:0] nxt_remain_q;

  logic [BeatCountW-1:0] beat_reserved_q;
  logic fire;
  logic same_buf;
  logic [CandBeatHits-1:0] issue_cur;
  logic [CandBeatHits-1:0] issue_nxt;
  logic [NumHsBanks-1:0] cur_banks;
  logic cur_final;
  logic advance;
  logic nxt_load;

  assign fire = (beat_reserved_q < BeatCountW'(BeatFifoDepth));

  // The hitstore takes one buffer per cycle, so the next beat waits at an event boundary
  assign same_buf = !cur_valid_q || (nxt_q.hbuf == cur_q.hbuf);

  always_comb begin
    cur_banks = '0;
    for (int unsigned k = 0; k < CandBeatHits; k++) begin
      issue_cur[k] = fire && cur_valid_q && cur_remain_q[k] &&
          ((cur_remain_q & cur_q.conflict[k]) == '0);
      if (issue_cur[k]) cur_banks[cur_q.hits[k].idx[BankW-1:0]] = 1'b1;
    end
    for (int unsigned k = 0; k < CandBeatHits; k++) begin
      issue_nxt[k] = fire && nxt_valid_q && same_buf && nxt_remain_q[k] &&
          !cur_banks[nxt_q.hits[k].idx[BankW-1:0]] && ((nxt_remain_q & nxt_q.conflict[k]) == '0);
    end
  end

  assign cur_final = !cur_valid_q || ((cur_remain_q & ~issue_cur) == '0);
  assign advance = fire && cur_final;
  assign nxt_load = advance || !nxt_valid_q;
  assign split_take = list_valid_q && nxt_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      nxt_valid_q <= 1'b0;
    end else begin
      if (advance) begin
        cur_valid_q <= nxt_valid_q;
      end
      if (nxt_load) begin
        nxt_valid_q <= list_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      cur_q <= nxt_q;
      cur_remain_q <= nxt_remain_q & ~issue_nxt;
    end else begin
      cur_remain_q <= cur_remain_q & ~issue_cur;
    end
    if (nxt_load) begin
      nxt_q <= split_slot;
      nxt_remain_q <= split_slot.used;
    end else begin
      nxt_remain_q <= nxt_remain_q & ~issue_nxt;
    end
  end

  // Hitstore requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hs.en <= '0;
    end else begin
      hs.en <= '0;
      for (int unsigned k = 0; k < CandBeatHits; k++) begin
        if (issue_cur[k]) hs.en[cur_q.hits[k].idx[BankW-1:0]] <= 1'b1;
        if (issue_nxt[k]) hs.en[nxt_q.hits[k].idx[BankW-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    hs.hbuf <= cur_valid_q ? cur_q.hbuf : nxt_q.hbuf;
    for (int unsigned k = 0; k < CandBeatHits; k++) begin
      if (issue_cur[k]) hs.addr[cur_q.hits[k].idx[BankW-1:0]] <= cur_q.hits[k].idx[HitIdxW-1:BankW];
      if (issue_nxt[k]) hs.addr[nxt_q.hits[k].idx[BankW-1:0]] <= nxt_q.hits[k].idx[HitIdxW-1:BankW];
    end
  end

  // Parts travel alongside the hitstore reads
  logic [HsStages-1:0] part_valid_q;
  beat_part_t part_q[HsStages];
  beat_part_t part_new;

  always_comb begin
    part_new.push = cur_valid_q && cur_final;
    part_new.shift = cur_final;
    part_new.header = cur_q.header;
    part_new.last = cur_q.last;
    part_new.hdr = cur_q.hdr;
    part_new.hit_valid = cur_q.used;
    part_new.issued = issue_cur;
    part_new.hits = cur_q.hits;
    part_new.issued_nxt = issue_nxt;
    for (int unsigned k = 0; k < CandBeatHits; k++) begin
      part_new.nxt_bank[k] = nxt_q.hits[k].idx[BankW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid_q <= '0;
    end else begin
      part_valid_q <= {part_valid_q[HsStages-2:0], fire && (cur_valid_q || nxt_valid_q)};
    end
  end

  always_ff @(posedge clk) begin
    part_q[0] <= part_new;
    for (int unsigned s = 1; s < HsStages; s++) begin
      part_q[s] <= part_q[s-1];
    end
  end

  // Collect the coordinates of the current and the next beat
  beat_part_t part_out;
  gpos_t [CandBeatHits-1:0] cur_pos_q;
  gpos_t [CandBeatHits-1:0] nxt_pos_q;
  gpos_t [CandBeatHits-1:0] cur_pos;
  gpos_t [CandBeatHits-1:0] nxt_pos;
  cand_beat_t beat_push;
  logic beat_push_valid;

  assign part_out = part_q[HsStages-1];

  always_comb begin
    for (int unsigned k = 0; k < CandBeatHits; k++) begin
      cur_pos[k] = part_out.issued[k] ?
          gpos_t'(hs.data[part_out.hits[k].idx[BankW-1:0]][$bits(gpos_t)-1:0]) : cur_pos_q[k];
      nxt_pos[k] = part_out.issued_nxt[k] ?
          gpos_t'(hs.data[part_out.nxt_bank[k]][$bits(gpos_t)-1:0]) : nxt_pos_q[k];
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid_q[HsStages-1]) begin
      if (part_out.shift) begin
        cur_pos_q <= nxt_pos;
        nxt_pos_q <= '0;
      end else begin
        cur_pos_q <= cur_pos;
        nxt_pos_q <= nxt_pos;
      end
    end
  end

  always_comb begin
    beat_push_valid = part_valid_q[HsStages-1] && part_out.push;
    beat_push.header = part_out.header;
    beat_push.last = part_out.last;
    beat_push.hdr = part_out.hdr;
    beat_push.hit_valid = part_out.hit_valid;
    for (int unsigned k = 0; k < CandBeatHits; k++) begin
      cand_hit_t hit;
      hit.layer = part_out.hits[k].layer;
      hit.idx = part_out.hits[k].idx;
      hit.pos = cur_pos[k];
      beat_push.hits[k] = part_out.hit_valid[k] ? hit : '0;
    end
  end

  // Output beats
  logic [BeatCountW-1:0] beat_count;

  otf_scan_fifo #(
      .Depth(BeatFifoDepth),
      .Width($bits(cand_beat_t))
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (beat_push_valid),
      .push_data (beat_push),
      .pop       (cand.valid && cand.ready),
      .head_valid(cand.valid),
      .head_data (cand.beat),
      .count     (beat_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_reserved_q <= '0;
    end else begin
      beat_reserved_q <= beat_reserved_q + BeatCountW'(advance && cur_valid_q) -
          BeatCountW'(cand.valid && cand.ready);
    end
  end

  assign build_idle = !prep_valid_q && !list_valid_q && !cur_valid_q && !nxt_valid_q && (part_valid_q == '0) &&
      (beat_reserved_q == '0) && (beat_count == '0);

endmodule
