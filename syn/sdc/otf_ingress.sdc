# Ingress unit constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

# Reset leaf and link registers of the top level
input_budget 448 rst_n
input_budget 806 {link_tdata link_valid link_tlast}

# Configuration from otf_cfg
input_budget 734 {cfg_enable cfg_active_bank cfg_blk_layer cfg_link_enable cfg_marker_timeout}

# Lanes to otf_geom
output_budget 1277 {lane_valid lane_hit lane_hbuf lane_bank lane_eoe}

# Event records to otf_scan, with its ready and buffer release
output_budget 1196 {ev_valid ev_rec}
input_budget 1124 {ev_ready fill_release_valid fill_release_buf}

# Fill control from otf_hough
input_budget 940 {fill_hold fill_ready}

# Status to otf_cfg
output_budget 948 {stat idle}

check_budgets
