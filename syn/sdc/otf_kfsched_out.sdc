# Scheduler output constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n

# Tracks from the lanes, and the grant back to them
input_budget 450 lane_valid
input_budget 750 lane_track
output_budget 550 lane_ready

# Tracks to otf_refit, from the output FIFO's registers
output_budget 1614 {track_valid track_trk}
input_budget 1067 track_ready

# Refit commands, registered here and decoded for the lanes
input_budget 736 {refit_valid refit_cmd}
output_budget 1383 {cmd_valid cmd_entry cmd_refit cmd_drop}

# Releases from the lanes, gathered for admission
input_budget 650 lane_release
output_budget 883 {release_valid release_lane}

# Leaving events to admission, from registers
output_budget 1483 {leave_valid leave_slot}

input_budget 750 {admit_idle lane_idle}
output_budget 948 idle

check_budgets
