// Top-level testbench types and helpers

package tb_top_pkg;

  typedef struct packed {
    longint cycle;
    logic last;
    logic [63:0] data;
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
    TallyEventsDropped
  } tally_e;

  typedef struct packed {
    longint cycle;
    apb_kind_e kind;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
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
      return $sformatf(
          "tag %02h tracks %0d cands %0d hits %0d bank %0d flags %04h late %03h",
          word[126:119],
          word[118:111],
          word[110:103],
          word[102:91],
          word[90],
          word[89:74],
          word[73:62]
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

  // Error bookkeeping, the first message is read by the testbench at the end
  class Status;
    int errors;
    // verilator lint_off UNUSEDSIGNAL
    string first;
    // verilator lint_on UNUSEDSIGNAL

    function new();
      errors = 0;
      first  = "";
    endfunction

    function void error(string message);
      $display("ERROR: %s", message);
      if (errors == 0) first = message;
      errors++;
    endfunction

  endclass

  // verilator lint_on DECLFILENAME

endpackage
