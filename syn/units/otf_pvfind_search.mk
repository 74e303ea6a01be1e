# Vertex search

# Laid out in parts of the vertex finder at 64 bins (NUM_BINS) instead of the
# 256 of the product. The unit still has 69,744 cells at 64 bins, so the word
# and trailer control with the histogram and the search are parts of their own.

# No macros, so 30 % leaves the padded cells about half of the core
export CORE_UTILIZATION = 30

# The histogram and settings from the control part on the bottom, the result
# back to it on the bottom as well
export OTF_PINS_BOTTOM = histogram search_window search_shift search_min_sum vtx_z0 vtx_sum vtx_tracks no_vertex

# The histogram alone takes more slots than one pin layer gives on a side of
# this die, as in otf_scan
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# The reciprocal table (256 entries of 17 bits) is read as a constant memory,
# which is mapped to logic, above the flow's limit of 4096 bits
export SYNTH_MEMORY_MAX_BITS = 8192
