# Vertex finder window sums and maximum tree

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

# Bin weights and the window from the control part on the left, the best
# window to the vertex part on the right
export OTF_PINS_LEFT = histogram_weight search_window
export OTF_PINS_RIGHT = best_sum best_index

# Place pins one track apart instead of the placer's two, because the ports
# between parts take more slots than a side of this die gives at two
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
