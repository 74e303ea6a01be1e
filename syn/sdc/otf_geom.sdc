# Geometry unit constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n

# Configuration and geometry table from otf_cfg
input_budget 734 {cfg_blk_layer cfg_sector_phi cfg_ref_radius cfg_phi_row_scale cfg_col_step_scale
  cfg_bend_tol}
input_budget 953 {geotab_req geotab_we geotab_addr geotab_wdata}
output_budget 1174 {geotab_rvalid geotab_rdata}

# Lanes from otf_ingress
input_budget 856 {lane_valid lane_hit lane_hbuf lane_bank lane_eoe}

# Hits to otf_hitstore and otf_hough
output_budget 1077 {geo_valid geo_idx geo_pos geo_ht geo_hbuf geo_eoe}

output_budget 948 idle

check_budgets
