// Candidates with their hits from the scan to the scheduler

interface otf_cand_if;
  import otf_pkg::*;

  logic valid;
  logic ready;
  cand_beat_t beat;

  modport src(output valid, beat, input ready);
  modport dst(input valid, beat, output ready);
endinterface
