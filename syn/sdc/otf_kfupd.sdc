# Kalman worker constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n
input_budget 734 {cfg_ref_radius cfg_hit_var_rphi cfg_hit_var_z cfg_ms_rphi cfg_ms_z}

# Requests from otf_kfsched and results back
input_budget 1222 {kf_req_valid kf_req}
output_budget 1648 {kf_res_valid kf_res}

check_budgets
