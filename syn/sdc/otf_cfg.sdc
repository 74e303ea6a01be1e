# Configuration unit constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

# Resets and reset-done flags from the reset trees
input_budget 448 {presetn rst_n apb_rst_done dp_rst_done}

# APB, a port of the block
input_budget 675 {psel penable pwrite paddr pwdata pstrb pprot}
output_budget 675 {pready prdata pslverr}

# Configuration to every unit
output_budget 1399 {cfg_enable cfg_active_bank cfg_bank cfg_blk_layer}

# Status of every unit and the late links of each event through the top-level gates
input_budget 1235 {cfg_dp_idle cfg_stat cfg_late_valid cfg_late_links}

# Geometry table of otf_geom
output_budget 1180 {geotab_req geotab_we geotab_addr geotab_wdata}
input_budget 959 {geotab_rvalid geotab_rdata}

check_budgets
