# Hit store constraints

# The registers of this unit were clocked 546 to 598 ps after the clock port
# at WC and 443 ps at BC in its layouts.
set clock_insertion 550
set clock_insertion_spread 155
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n

# Hits from otf_geom
input_budget 1056 {geo_valid geo_idx geo_pos geo_hbuf}

# Reads by otf_scan
input_budget 1229 {hs_en hs_hbuf hs_addr}
output_budget 1250 hs_data

check_budgets
