# Select unit constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n
input_budget 734 {cfg_ref_radius cfg_chi2_cut_rphi cfg_chi2_cut_rz cfg_qopt_cut cfg_overlap_band}

# Tracks from otf_refit
input_budget 1095 {track_valid track_trk}
output_budget 1349 track_ready

# Retirements to otf_egress
output_budget 1064 {ret_valid ret_ret}
input_budget 941 ret_ready

output_budget 948 stat

check_budgets
