# Vertex finder control and histogram constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

input_budget 448 rst_n
input_budget 734 {cfg_pv_bin_shift cfg_pv_window cfg_pv_min_sum cfg_pv_weight}

# Words from otf_sideband
input_budget 1084 {in_valid in_word in_bank}
output_budget 1257 in_ready

# Track stream, a port of the block
output_budget 675 {out_tdata out_tvalid out_tlast}
input_budget 675 out_tready

output_budget 948 {stat idle}

# Histogram and search settings to the peak and vertex parts, from registers
output_budget 1683 {histogram search_window search_shift search_min_sum}

# Search result, from registers of the vertex part
input_budget 450 {vtx_z0 vtx_sum vtx_tracks no_vertex}

check_budgets
