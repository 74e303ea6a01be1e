# Scan unit constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n
input_budget 734 cfg_majority

# Events from otf_ingress
input_budget 937 {ev_valid ev_rec}
output_budget 1009 {ev_ready fill_release_valid fill_release_buf}

# Bins of otf_hough
input_budget 882 {bin_fill_done bin_fill_buf bin_fill_bin_full bin_rd_data}
output_budget 938 {bin_rd_en bin_rd_buf bin_rd_row bin_clr_en bin_clr_buf bin_clr_row}

# Hit store reads
output_budget 904 {hs_en hs_hbuf hs_addr}
input_budget 883 hs_data

# Event slots of otf_egress
output_budget 966 {slot_start_valid slot_start_rec slot_done_valid slot_done_slot slot_done_count
  slot_done_flags}
input_budget 882 {slot_start_ready slot_start_drop slot_start_slot slot_done_ready}

# Candidates to otf_kfsched
output_budget 1505 {cand_valid cand_beat}
input_budget 1178 cand_ready

output_budget 948 {stat idle}

check_budgets
