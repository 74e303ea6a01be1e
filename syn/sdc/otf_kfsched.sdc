# Scheduler constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n
input_budget 734 cfg_seed_cov

# Candidates from otf_scan
input_budget 628 {cand_valid cand_beat}
output_budget 955 cand_ready

# Workers
output_budget 911 {kf_req_valid kf_req}
input_budget 485 {kf_res_valid kf_res}

# Tracks to otf_refit, from the output FIFO's registers
output_budget 1614 {track_valid track_trk}
input_budget 1067 track_ready

# Refit commands
input_budget 736 {refit_valid refit_cmd}

output_budget 948 idle

check_budgets
