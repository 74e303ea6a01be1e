# Hough array constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n

# Hits from otf_geom
input_budget 1056 {geo_valid geo_ht geo_hbuf geo_eoe}

# Fill control to otf_ingress
output_budget 1193 {fill_hold fill_ready}

# Bin reads and clears by otf_scan
output_budget 1251 {bin_fill_done bin_fill_buf bin_fill_bin_full bin_rd_data}
input_budget 1195 {bin_rd_en bin_rd_buf bin_rd_row bin_clr_en bin_clr_buf bin_clr_row}

output_budget 948 {stat idle}

check_budgets
