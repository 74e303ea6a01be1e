# Sideband core constraints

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

# Own tracks to the matches, read from the list RAMs, which take most of the cycle
output_budget 650 {list_valid_lo list_beat_lo list_valid_hi list_beat_hi list_index}

# Held tracks and tolerances to the matches, from registers
output_budget 1733 {hold_count_lo hold_tracks_lo hold_count_hi hold_tracks_hi tol_qopt tol_phi0 tol_cot tol_z0}

# Results of the matches, from their registers
input_budget 400 {match_valid_lo match_index_lo match_hit_lo match_theirs_lo match_valid_hi match_index_hi
  match_hit_hi match_theirs_hi}

check_budgets
