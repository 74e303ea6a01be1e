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
  logic seq_take;

  assign list_ready = !list_valid_q || seq_take;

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

  // Sequencer: a header, then the hit beats in order
  typedef enum logic {
    PhaseHeader,
    PhaseBeat
  } phase_e;

  logic seq_valid_q;
  phase_e phase_q;
  logic [1:0] beat_q;
  logic [CandBeatHits-1:0] cur_remain_q;
  logic [CandBeatHits-1:0] nxt_remain_q;
  cand_hdr_t seq_hdr_q;
  logic seq_hbuf_q;
  hit_ref_t [HitSlots-1:0] seq_list_q;
  logic [HitSlots-1:0] seq_used_q;
  logic [1:0] seq_last_beat_q;
  logic [BeatsMax-1:0][CandBeatHits-1:0][CandBeatHits-1:0] seq_conflict_q;

  logic [BeatCountW-1:0] beat_reserved_q;
  logic seq_fire;
  logic [1:0] nxt_beat;
  hit_ref_t [CandBeatHits-1:0] cur_hits;
  hit_ref_t [CandBeatHits-1:0] nxt_hits;
  logic [CandBeatHits-1:0] cur_used;
  logic [CandBeatHits-1:0] issue_cur;
  logic [CandBeatHits-1:0] issue_nxt;
  logic [NumHsBanks-1:0] cur_banks;
  logic part_final;
  logic cand_final;

  assign seq_fire = seq_valid_q && (beat_reserved_q < BeatCountW'(BeatFifoDepth));
  assign nxt_beat = (phase_q == PhaseHeader) ? 2'd0 : beat_q + 1'b1;
  assign cur_hits = seq_list_q[beat_q*CandBeatHits+:CandBeatHits];
  assign nxt_hits = seq_list_q[(32'(nxt_beat)%BeatsMax)*CandBeatHits+:CandBeatHits];
  assign cur_used = seq_used_q[beat_q*CandBeatHits+:CandBeatHits];

  // Read each remaining hit of the current beat whose bank no earlier one uses, and fill the
  // banks left over with hits of the next beat so that a conflict rarely costs a cycle
  always_comb begin
    cur_banks = '0;
    for (int unsigned k = 0; k < CandBeatHits; k++) begin
      issue_cur[k] = (phase_q == PhaseBeat) && cur_remain_q[k] &&
          ((cur_remain_q & seq_conflict_q[beat_q][k]) == '0);
      if (issue_cur[k]) cur_banks[cur_hits[k].idx[BankW-1:0]] = 1'b1;
    end
    for (int unsigned k = 0; k < CandBeatHits; k++) begin
      issue_nxt[k] = nxt_remain_q[k] && !cur_banks[nxt_hits[k].idx[BankW-1:0]] &&
          ((nxt_remain_q & seq_conflict_q[32'(nxt_beat)%BeatsMax][k]) == '0);
    end
  end

  assign part_final = (phase_q == PhaseHeader) || ((cur_remain_q & ~issue_cur) == '0);
  assign cand_final = (phase_q == PhaseBeat) && part_final && (beat_q == seq_last_beat_q);
  assign seq_take   = list_valid_q && (!seq_valid_q || (seq_fire && cand_final));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_valid_q <= 1'b0;
      phase_q <= PhaseHeader;
      beat_q <= '0;
    end else if (seq_take) begin
      seq_valid_q <= 1'b1;
      phase_q <= PhaseHeader;
      beat_q <= '0;
    end else if (seq_fire) begin
      if (cand_final) begin
        seq_valid_q <= 1'b0;
      end else if (phase_q == PhaseHeader) begin
        phase_q <= PhaseBeat;
      end else if (part_final) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // The next beat becomes the current one after each final part
  always_ff @(posedge clk) begin
    if (seq_take) begin
      seq_hdr_q <= list_hdr_q;
      seq_hbuf_q <= list_hbuf_q;
      seq_list_q <= list_q;
      seq_used_q <= list_used_q;
      seq_last_beat_q <= list_last_beat_q;
      seq_conflict_q <= list_conflict;
      cur_remain_q <= '0;
      nxt_remain_q <= list_used_q[CandBeatHits-1:0];
    end else if (seq_fire) begin
      if (part_final) begin
        cur_remain_q <= nxt_remain_q & ~issue_nxt;
        nxt_remain_q <= (32'(nxt_beat) + 1 > 32'(seq_last_beat_q)) ? '0 :
            seq_used_q[((32'(nxt_beat)+1)%BeatsMax)*CandBeatHits+:CandBeatHits];
      end else begin
        cur_remain_q <= cur_remain_q & ~issue_cur;
        nxt_remain_q <= nxt_remain_q & ~issue_nxt;
      end
    end
  end

  // Hitstore requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hs.en <= '0;
    end else begin
      hs.en <= '0;
      if (seq_fire) begin
        for (int unsigned k = 0; k < CandBeatHits; k++) begin
          if (issue_cur[k]) hs.en[cur_hits[k].idx[BankW-1:0]] <= 1'b1;
          if (issue_nxt[k]) hs.en[nxt_hits[k].idx[BankW-1:0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    hs.hbuf <= seq_hbuf_q;
    for (int unsigned k = 0; k < CandBeatHits; k++) begin
      if (issue_cur[k]) hs.addr[cur_hits[k].idx[BankW-1:0]] <= cur_hits[k].idx[HitIdxW-1:BankW];
      if (issue_nxt[k]) hs.addr[nxt_hits[k].idx[BankW-1:0]] <= nxt_hits[k].idx[HitIdxW-1:BankW];
    end
  end

  // Parts travel alongside the hitstore reads
  logic [HsStages-1:0] part_valid_q;
  beat_part_t part_q[HsStages];
  beat_part_t part_new;

  always_comb begin
    part_new.header = (phase_q == PhaseHeader);
    part_new.last = cand_final;
    part_new.final_part = part_final;
    part_new.hdr = seq_hdr_q;
    part_new.hit_valid = (phase_q == PhaseHeader) ? '0 : cur_used;
    part_new.issued = issue_cur;
    part_new.hits = cur_hits;
    part_new.issued_nxt = seq_fire ? issue_nxt : '0;
    for (int unsigned k = 0; k < CandBeatHits; k++) begin
      part_new.nxt_bank[k] = nxt_hits[k].idx[BankW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid_q <= '0;
    end else begin
      part_valid_q <= {part_valid_q[HsStages-2:0], seq_fire};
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
      if (part_out.final_part) begin
        cur_pos_q <= nxt_pos;
        nxt_pos_q <= '0;
      end else begin
        cur_pos_q <= cur_pos;
        nxt_pos_q <= nxt_pos;
      end
    end
  end

  always_comb begin
    beat_push_valid = part_valid_q[HsStages-1] && part_out.final_part;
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
      beat_reserved_q <= beat_reserved_q + BeatCountW'(seq_fire && part_final) -
          BeatCountW'(cand.valid && cand.ready);
    end
  end

  assign build_idle = !prep_valid_q && !list_valid_q && !seq_valid_q && (part_valid_q == '0) &&
      (beat_reserved_q == '0) && (beat_count == '0);

endmodule
