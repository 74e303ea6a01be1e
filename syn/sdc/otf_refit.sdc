# Refit stage constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n
input_budget 734 {cfg_ref_radius cfg_chi2_cut_rphi cfg_chi2_cut_rz cfg_hit_var_rphi cfg_hit_var_z
  cfg_ms_rphi cfg_ms_z}

# Tracks from otf_kfsched, with the ready from the counts of both queues
input_budget 519 {track_in_valid track_in_trk}
output_budget 1066 track_in_ready

# Tracks to otf_select
output_budget 1038 {track_out_valid track_out_trk}
input_budget 784 track_out_ready

# Refit commands to otf_kfsched
output_budget 1397 {refit_valid refit_cmd}

output_budget 948 {stat idle}

check_budgets
