# Vertex finder control and histogram

# Laid out in parts of the vertex finder at 64 bins (NUM_BINS) instead of the
# 256 of the product. The unit still has 69,744 cells at 64 bins and its search
# alone 48,660, so the control with the histogram, the window sums with the
# maximum tree, and the chosen window with the mean are parts of their own.

# No macros, so 30 % leaves the padded cells about half of the core
export CORE_UTILIZATION = 30

# Words from the sideband unit on the left, the track stream on the right, and
# the search parts on top
export OTF_PINS_LEFT = in_valid in_ready in_word in_bank
export OTF_PINS_RIGHT = out_tdata out_tvalid out_tlast out_tready
export OTF_PINS_TOP = histogram search_window search_shift search_min_sum vtx_z0 vtx_sum vtx_tracks no_vertex
export OTF_PINS_BOTTOM = rst_n cfg_pv_bin_shift cfg_pv_window cfg_pv_min_sum cfg_pv_weight stat idle

# The histogram alone takes more slots than one pin layer gives on the top
# side of this die, as in otf_scan
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Place pins one track apart instead of the placer's two, because the ports
# between parts take more slots than a side of this die gives at two
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
