# Sideband lower-side match constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n

# Own tracks from the list RAMs of otf_sideband_core, registered on arrival
input_budget 1483 {in_valid in_beat in_index}

# Held tracks and tolerances from registers of otf_sideband_core
input_budget 400 {hold_count hold_tracks tol_qopt tol_phi0 tol_cot tol_z0}

# Results to otf_sideband_core, from registers
output_budget 1733 {out_valid out_index out_match out_theirs}

check_budgets
