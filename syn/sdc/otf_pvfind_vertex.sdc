# Vertex finder chosen window and mean constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

# Histogram and search settings, from registers of the control part
input_budget 450 {histogram search_window search_shift search_min_sum}

# Best window, from registers of the peak part
input_budget 450 {best_sum best_index}

# Result to the control part, from registers
output_budget 1683 {vtx_z0 vtx_sum vtx_tracks no_vertex}

check_budgets
