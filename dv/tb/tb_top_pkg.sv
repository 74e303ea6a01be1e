// Top-level testbench types and functions

package tb_top_pkg;

  typedef struct packed {
    longint cycle;
    logic last;
    logic [63:0] data;
    // Tag of the marker that ends the beat's event on its link, if one follows
    logic [7:0] tag;
    logic ended;
  } beat_t;

  typedef enum int unsigned {
    OpWrite,
    OpWriteErr,
    OpRead,
    OpReadErr,
    OpReadTally,
    OpWaitOutput
  } apb_kind_e;

  // Counters that a load case compares with the trailers seen
  typedef enum int unsigned {
    TallyEventsIn,
    TallyEventsOut,
    TallyEventsDropped,
    TallyVertices
  } tally_e;

  typedef struct packed {
    longint cycle;
    apb_kind_e kind;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [3:0] strb;
    logic [2:0] prot;
    tally_e tally;
  } apb_op_t;

  typedef enum int unsigned {
    CtrlRstN,
    CtrlPresetN,
    CtrlReady,
    CtrlBackpressure,
    CtrlLatencyLimit,
    CtrlFirstBeat,
    CtrlMinDropped,
    CtrlResetInSearch,
    CtrlTrailerHeld,
    CtrlEnd
  } ctrl_kind_e;

  typedef struct packed {
    longint cycle;
    ctrl_kind_e kind;
    int value;
  } ctrl_op_t;

  typedef enum int unsigned {
    ExpTrack,
    ExpTrailer,
    ExpMasked,
    ExpSkip,
    ExpLoad
  } exp_kind_e;

  typedef struct packed {
    exp_kind_e kind;
    logic [127:0] word;
    logic [127:0] mask;
  } expect_t;

  function automatic string op_name(apb_kind_e kind);
    case (kind)
      OpWrite: return "write";
      OpWriteErr: return "write (error expected)";
      OpRead: return "read";
      OpReadTally: return "counter read";
      OpWaitOutput: return "wait for the output";
      default: return "read (error expected)";
    endcase
  endfunction

  // Hex text of any length up to 128 bits, with an optional 0x
  function automatic logic [127:0] parse_hex(string text);
    logic [127:0] value;
    value = '0;
    for (int i = 0; i < text.len(); i++) begin
      int c;
      c = int'(text[i]);
      if (c >= 48 && c <= 57) value = (value << 4) | 128'(c - 48);
      else if (c >= 97 && c <= 102) value = (value << 4) | 128'(c - 87);
      else if (c >= 65 && c <= 70) value = (value << 4) | 128'(c - 55);
      else if (c == 120 || c == 88) value = '0;
    end
    return value;
  endfunction

  // Trailer fields
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [7:0] trailer_tag(logic [127:0] word);
    return word[126:119];
  endfunction

  function automatic logic [15:0] trailer_flags(logic [127:0] word);
    return word[89:74];
  endfunction

  function automatic bit has_flag(logic [127:0] word, int unsigned flag);
    return word[74+flag];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Tag t is newer than tag r when (t - r) mod 256 lies in 1 to 127
  function automatic bit tag_newer(logic [7:0] tag, logic [7:0] reference);
    logic [7:0] distance;
    distance = tag - reference;
    return distance != 0 && !distance[7];
  endfunction

  // Short text of a track or trailer word for messages
  function automatic string describe_word(logic [127:0] word);
    shortint qopt;
    int phi0;
    shortint cot;
    shortint z0;
    if (word[127]) begin
      z0 = word[61:46];
      return $sformatf(
          "tag %02h tracks %0d cands %0d hits %0d bank %0d flags %04h late %03h vertex %0d sum %0d tracks %0d",
          word[126:119],
          word[118:111],
          word[110:103],
          word[102:91],
          word[90],
          word[89:74],
          word[73:62],
          z0,
          word[45:34],
          word[33:26]
      );
    end
    qopt = word[15:0];
    phi0 = 32'($signed(word[33:16]));
    cot  = word[49:34];
    z0   = word[65:50];
    return $sformatf(
        "cand %0d mask %02h qopt %0d phi0 %0d cot %0d z0 %0d chi2 %0d/%0d",
        word[126:120],
        word[115:110],
        qopt,
        phi0,
        cot,
        z0,
        word[95:82],
        word[109:96]
    );
  endfunction

  // Line reader for vector files, comments after #
  // verilator lint_off DECLFILENAME
  class VecFile;
    int fd;

    function bit open(string path);
      fd = $fopen(path, "r");
      return fd != 0;
    endfunction

    function bit next(ref string tok[$]);
      string line;
      tok.delete();
      if (fd == 0) return 0;
      while (tok.size() == 0) begin
        if ($fgets(line, fd) == 0) begin
          $fclose(fd);
          fd = 0;
          return 0;
        end
        split(line, tok);
      end
      return 1;
    endfunction

    static function void split(string line, ref string tok[$]);
      string word;
      word = "";
      for (int i = 0; i < line.len(); i++) begin
        byte c;
        c = line[i];
        if (c == "#") break;
        if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
          if (word.len() > 0) tok.push_back(word);
          word = "";
        end else begin
          word = {word, string'(c)};
        end
      end
      if (word.len() > 0) tok.push_back(word);
    endfunction
  endclass

  // Seeded xorshift so that backpressure is the same in every simulator
  class Xorshift;
    logic [31:0] state;

    function new(int seed);
      state = 32'(seed) ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1;
    endfunction

    function int unsigned below(int unsigned limit);
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state % limit;
    endfunction
  endclass

  // FIFO-full pulses of otf_top, driven by a bound tap where the stat bus exists
  bit [otf_pkg::NumLinks-1:0] link_full_pulses;
  bit link_full_tapped;

  // Resets of otf_pvfind that met a trailer in its search, and cycles in which a trailer was held in
  // the unit by the output, counted by a tap where the unit exists
  longint pv_resets_in_search;
  longint pv_held_cycles;
  longint pv_resets_by_tag[bit [7:0]];
  longint pv_held_by_tag[bit [7:0]];
  bit pv_search_tapped;

  // Sent trailers taken into the search so far and the tag of the last one, as registered by the tap,
  // so a reader at a clock edge sees the trailers taken up to the edge before
  longint pv_searches_started;
  logic [7:0] pv_search_tag;

  // Link beats as taken at the ports
  typedef struct {
    longint taken;
    bit last;
    bit ended;
    bit startup;
    logic [7:0] tag;
  } sent_beat_t;

  typedef struct {
    longint cycle;
    logic [7:0] tag;
    logic [15:0] flags;
  } trailer_note_t;

  // FIFO-full pulses against the LINK_FULL flag of every trailer
  // verilator lint_off UNUSEDSIGNAL
  class LinkLossCheck;
    localparam int unsigned Links = otf_pkg::NumLinks;
    localparam int unsigned FlagLinkFull = 0;
    localparam int unsigned FlagTagJump = 6;
    localparam int unsigned FlagDropped = 10;
    localparam int unsigned FlagTrailerLost = 12;
    // The beat reaches ingress one cycle after its transfer, but the delay of its stat pulse is not
    // specified, so the delay is taken as the one in this range under which every pulse meets a beat
    localparam int unsigned LagMin = 1;
    localparam int unsigned LagMax = 4;
    // A window holds at most this many tags, the rest of the tag circle being older
    localparam int unsigned MaxSpan = 127;
    localparam int unsigned ShownGaps = 20;

    sent_beat_t sent[Links][$];
    longint pulses[Links][$];
    trailer_note_t trailers[$];
    bit marker_seen[Links];
    longint stale_cycles;
    int gaps;

    function new(longint stale);
      stale_cycles = stale;
      foreach (marker_seen[i]) marker_seen[i] = 1'b0;
    endfunction

    // Start-up follows every data path reset
    function void reset();
      foreach (marker_seen[i]) marker_seen[i] = 1'b0;
    endfunction

    function void beat(int link, longint cycle, beat_t b);
      sent_beat_t s;
      s.taken = cycle;
      s.last = b.last;
      s.ended = b.ended;
      s.tag = b.tag;
      s.startup = !marker_seen[link];
      if (b.last) marker_seen[link] = 1'b1;
      sent[link].push_back(s);
    endfunction

    function void pulse(int link, longint cycle);
      pulses[link].push_back(cycle);
    endfunction

    function void trailer(longint cycle, logic [127:0] word);
      trailer_note_t t;
      t.cycle = cycle;
      t.tag   = word[126:119];
      t.flags = word[89:74];
      trailers.push_back(t);
    endfunction

    // Index of the beat taken at each pulse cycle minus lag, or -1
    function bit find_beats(int link, int unsigned lag, ref int index[$]);
      int k;
      k = 0;
      index.delete();
      foreach (pulses[link][p]) begin
        longint want;
        want = pulses[link][p] - longint'(lag);
        while (k < sent[link].size() && sent[link][k].taken < want) k++;
        if (k >= sent[link].size() || sent[link][k].taken != want) return 1'b0;
        index.push_back(k);
      end
      return 1'b1;
    endfunction

    // First trailer of a tag seen after a cycle
    function int trailer_of(logic [7:0] tag, longint after);
      foreach (trailers[k]) begin
        if (trailers[k].cycle > after && trailers[k].cycle <= after + stale_cycles &&
            trailers[k].tag == tag)
          return k;
      end
      return -1;
    endfunction

    function bit tag_lost_after(longint after);
      foreach (trailers[k]) begin
        if (trailers[k].cycle > after && trailers[k].cycle <= after + stale_cycles &&
            (trailers[k].flags[FlagTagJump] || trailers[k].flags[FlagTrailerLost]))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Mark the events of every gap under one lag, as the events from the first lost beat's to the
    // first marker written after the gap
    function void windows(int unsigned lag, bit show, otf_tb_verdict_pkg::ErrorLog status, ref bit need[$],
                          ref bit allow[$]);
      foreach (need[k]) need[k] = 1'b0;
      foreach (allow[k]) allow[k] = 1'b0;
      for (int link = 0; link < Links; link++) begin
        int index[$];
        bit lost [$];
        int k;
        if (pulses[link].size() == 0) continue;
        void'(find_beats(link, lag, index));
        foreach (sent[link][j]) lost.push_back(1'b0);
        foreach (index[p]) lost[index[p]] = 1'b1;

        k = 0;
        while (k < sent[link].size()) begin
          int first;
          int last;
          int marker;
          int hits;
          int markers;
          logic [7:0] span;
          if (!lost[k] || sent[link][k].startup) begin
            k++;
            continue;
          end
          first = k;
          hits = 0;
          markers = 0;
          while (k < sent[link].size() && lost[k]) begin
            if (sent[link][k].last) markers++;
            else hits++;
            k++;
          end
          last   = k - 1;

          // Find the marker that ends the loss state
          marker = -1;
          for (int j = last + 1; j < sent[link].size(); j++) begin
            if (sent[link][j].last && !lost[j]) begin
              marker = j;
              break;
            end
          end
          if (last + 1 >= sent[link].size()) begin
            if (show) gaps++;
            if (show && gaps <= ShownGaps)
              $display(
                  "[loss] link %0d: %0d hits and %0d markers lost at the end of its stream, no beat marked",
                  link,
                  hits,
                  markers
              );
            continue;
          end
          if (marker < 0 || !sent[link][first].ended) begin
            status.error($sformatf(
                         "link %0d: beats lost from cycle %0d, and no marker is written after them",
                         link,
                         sent[link][first].taken
                         ));
            continue;
          end
          span = sent[link][marker].tag - sent[link][first].tag;
          if (int'(span) > MaxSpan) begin
            status.error($sformatf(
                         "link %0d: loss window from tag %02h to tag %02h is not in tag order",
                         link,
                         sent[link][first].tag,
                         sent[link][marker].tag
                         ));
            continue;
          end
          if (show) gaps++;
          if (show && gaps <= ShownGaps)
            $display(
                "[loss] link %0d: %0d hits and %0d markers lost, cycles %0d to %0d, tags %02h to %02h flagged",
                link,
                hits,
                markers,
                sent[link][first].taken,
                sent[link][last].taken,
                sent[link][first].tag,
                sent[link][marker].tag
            );

          for (int unsigned step = 0; step <= span; step++) begin
            logic [7:0] tag;
            int t;
            tag = sent[link][first].tag + 8'(step);
            t   = trailer_of(tag, sent[link][first].taken);
            if (t >= 0) begin
              need[t]  = 1'b1;
              allow[t] = 1'b1;
            end else if (show && !tag_lost_after(sent[link][first].taken)) begin
              status.error($sformatf(
                           "link %0d: no trailer of tag %02h after its beats were lost at cycle %0d",
                           link,
                           tag,
                           sent[link][first].taken
                           ));
            end
          end
        end
      end
    endfunction

    function void finish(otf_tb_verdict_pkg::ErrorLog status);
      bit need[$];
      bit allow[$];
      bit must[$];
      bit may[$];
      int lags[$];
      int count;

      // Without the stat bus no trailer may carry the flag
      if (!link_full_tapped)
        $display("[loss] no stat bus, LINK_FULL must be clear in every trailer");

      // Find the pulse delay
      count = 0;
      for (int link = 0; link < Links; link++) count += pulses[link].size();
      for (int unsigned lag = LagMin; lag <= LagMax; lag++) begin
        bit fits;
        int index[$];
        fits = 1'b1;
        for (int link = 0; link < Links; link++) fits &= find_beats(link, lag, index);
        if (fits) lags.push_back(int'(lag));
      end
      if (lags.size() == 0) begin
        status.error($sformatf(
                     "%0d link_full pulses, and no delay of %0d to %0d cycles places each on a beat",
                     count,
                     LagMin,
                     LagMax
                     ));
        return;
      end
      if (count > 0) begin
        string list;
        list = "";
        foreach (lags[k]) list = {list, $sformatf(" %0d", lags[k])};
        $display("[loss] %0d link_full pulses, pulse delays that fit:%s", count, list);
      end

      // Keep what every fitting delay requires and what any of them allows
      gaps = 0;
      foreach (trailers[k]) begin
        need.push_back(1'b0);
        allow.push_back(1'b0);
        must.push_back(1'b1);
        may.push_back(1'b0);
      end
      foreach (lags[n]) begin
        windows(lags[n], n == 0, status, need, allow);
        foreach (trailers[k]) begin
          must[k] &= need[k];
          may[k] |= allow[k];
        end
      end

      if (gaps > ShownGaps)
        $display("[loss] %0d gaps in all, the first %0d shown", gaps, ShownGaps);

      foreach (trailers[k]) begin
        bit flagged;
        flagged = trailers[k].flags[FlagLinkFull];
        if (must[k] && !flagged)
          status.error($sformatf(
                       "[%0d] tag %02h: lies in the window of a full link FIFO, LINK_FULL clear",
                       trailers[k].cycle,
                       trailers[k].tag
                       ));
        // A drop record carries the flags of all its events
        if (flagged && !may[k] && !trailers[k].flags[FlagDropped])
          status.error($sformatf(
                       "[%0d] tag %02h: LINK_FULL set outside the window of every full link FIFO",
                       trailers[k].cycle,
                       trailers[k].tag
                       ));
      end
    endfunction
  endclass
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_on DECLFILENAME

endpackage
