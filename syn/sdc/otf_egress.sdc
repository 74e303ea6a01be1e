# Egress unit constraints

# The registers of this unit were clocked 349 to 379 ps after the clock port
# at WC and 218 to 233 ps at BC in its layouts.
set clock_insertion 360
set clock_insertion_spread 135
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n

# Event slots of otf_scan
input_budget 1167 {slot_start_valid slot_start_rec slot_done_valid slot_done_slot slot_done_count
  slot_done_flags}
output_budget 1251 {slot_start_ready slot_start_drop slot_start_slot slot_done_ready}

# Retirements from otf_select
input_budget 1069 {ret_valid ret_ret}
output_budget 1192 ret_ready

# Words to otf_sideband
output_budget 1049 {out_valid out_word out_bank}
input_budget 876 out_ready

output_budget 948 {stat idle}

check_budgets
