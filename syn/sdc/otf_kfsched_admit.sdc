# Scheduler admission constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n

# Candidates from otf_scan
input_budget 628 {cand_valid cand_beat}
output_budget 955 cand_ready

# Lane choice, compared from the counts in this part
output_budget 683 choose_lanes

# Candidate to the lanes, from registers
output_budget 1483 {commit_lanes commit commit_hits}

# Updates issued by the lanes, from their request registers
input_budget 1222 lane_issue
input_budget 650 {lane_refit lane_refit_steps}

# Releases gathered from the lanes in the output part
input_budget 1250 {release_valid release_lane}

# Leaving events, from registers of the output part
input_budget 650 {leave_valid leave_slot}

output_budget 1383 admit_idle

check_budgets
