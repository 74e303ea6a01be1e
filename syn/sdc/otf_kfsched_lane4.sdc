# Scheduler lane 4 constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n
input_budget 734 cfg_seed_cov

# Lane choice and candidate from admission
input_budget 1450 choose_valid
input_budget 650 {commit_valid commit commit_hits}

# Worker
output_budget 911 {kf_req_valid kf_req}
input_budget 485 {kf_res_valid kf_res}

# Track to the output part, whose grant returns in the same cycle. The round
# robin of the grant takes the larger share.
output_budget 1683 out_valid
output_budget 1383 out_track
input_budget 1583 out_ready

# Refit decisions from registers of the output part
input_budget 750 {cmd_valid cmd_entry cmd_refit cmd_drop}

# Decision results to admission, from registers
output_budget 1483 {release_valid refit_valid refit_steps}

output_budget 1383 lane_idle

check_budgets
