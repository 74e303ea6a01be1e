# Vertex finder window sum and maximum constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

# Bin weights and window, from registers of the control part
input_budget 450 {histogram_weight search_window}

# Best window to the vertex part, from the last level of the tree
output_budget 1683 {best_sum best_index}

check_budgets
