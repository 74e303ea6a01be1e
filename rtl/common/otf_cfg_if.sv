// Configuration from otf_cfg to the units, status back

interface otf_cfg_if;
  import otf_pkg::*;

  logic enable;
  logic active_bank;
  bank_cfg_t bank[2];
  logic [GeomBlocks-1:0][LayerW-1:0] blk_layer;

  logic dp_idle;
  stat_t stat;
  logic late_valid;
  logic [NumLinks-1:0] late_links;

  modport cfg(output enable, active_bank, bank, blk_layer, input dp_idle, stat, late_valid, late_links);
  modport unit(input enable, active_bank, bank, blk_layer);
endinterface
