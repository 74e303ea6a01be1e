# Sideband unit constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n
input_budget 734 {cfg_sb_enable cfg_sb_timeout cfg_sb_tol_qopt cfg_sb_tol_phi0 cfg_sb_tol_cot cfg_sb_tol_z0}

# Words from otf_egress
input_budget 1084 {in_valid in_word in_bank}
output_budget 1257 in_ready

# Words to otf_pvfind
output_budget 1049 {out_valid out_word out_bank}
input_budget 876 out_ready

# Sideband links, registered at the top on the way in and gated by reset-done on the way out
input_budget 806 {rx_data rx_valid rx_last}
output_budget 675 {tx_data tx_valid tx_last}

output_budget 948 {stat idle}

check_budgets
