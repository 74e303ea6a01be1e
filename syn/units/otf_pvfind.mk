# Vertex finder unit

# No macros, so 30 % leaves the padded cells about half of the core
export CORE_UTILIZATION = 30

# Words from the sideband unit on the left, and the track stream leaves on the right
export OTF_PINS_LEFT = in_valid in_ready in_word in_bank
export OTF_PINS_RIGHT = out_tdata out_tvalid out_tlast out_tready
export OTF_PINS_BOTTOM = rst_n cfg_pv_bin_shift cfg_pv_window cfg_pv_min_sum cfg_pv_weight stat idle

# The reciprocal table (256 entries of 17 bits) is read as a constant memory,
# which is mapped to logic, above the flow's limit of 4096 bits
export SYNTH_MEMORY_MAX_BITS = 8192
