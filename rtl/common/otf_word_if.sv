// Output words from egress to the vertex finder

interface otf_word_if;
  import otf_pkg::*;

  logic valid;
  logic ready;
  logic [OutW-1:0] word;
  logic bank;

  modport src(output valid, word, bank, input ready);
  modport dst(input valid, word, bank, output ready);
endinterface
