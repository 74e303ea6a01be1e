# Vertex finder chosen window and mean

# Laid out in parts of the vertex finder at 64 bins (NUM_BINS) instead of the
# 256 of the product. The unit still has 69,744 cells at 64 bins and its search
# alone 48,660, so the control with the histogram, the window sums with the
# maximum tree, and the chosen window with the mean are parts of their own.

# No macros, so 30 % leaves the padded cells about half of the core
export CORE_UTILIZATION = 30

# The histogram alone takes more slots than one pin layer gives on a side of
# this die, as in otf_scan
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# The histogram and settings from the control part and the result back to it
# on the left, the best window from the peak part on the bottom
export OTF_PINS_LEFT = histogram search_window search_shift search_min_sum vtx_z0 vtx_sum vtx_tracks no_vertex
export OTF_PINS_BOTTOM = best_sum best_index

# The reciprocal table (256 entries of 17 bits) is read as a constant memory,
# which is mapped to logic, above the flow's limit of 4096 bits
export SYNTH_MEMORY_MAX_BITS = 8192

# Place pins one track apart instead of the placer's two, because the ports
# between parts take more slots than a side of this die gives at two
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
