# Scheduler lane 0

# Laid out in parts of the scheduler at 64 entries (NUM_ENTRIES) instead of the
# 256 of the product. Each of the six lanes then holds 11 or 10 entries instead
# of 43 or 42 and still has up to 32,565 cells, so admission, every lane and
# the output arbiter are parts of their own.
# This lane has 11 entries at that size (43 in the product).

# The utilization counts the macros but not their halos, as in otf_hough
export CORE_UTILIZATION = 25
export MACRO_PLACE_HALO = 5 5

# Candidates from admission on the left, the worker on the right, the output
# part on top
export OTF_PINS_LEFT = choose_valid commit_valid commit commit_hits refit_valid refit_steps
export OTF_PINS_RIGHT = kf_req_valid kf_req kf_res_valid kf_res
export OTF_PINS_TOP = out_valid out_ready out_track cmd_valid cmd_entry cmd_refit cmd_drop release_valid lane_idle
export OTF_PINS_BOTTOM = rst_n cfg_seed_cov

# More pins than one layer gives on a side of this die, as in otf_scan
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Place pins one track apart instead of the placer's two, because the ports
# between parts take more slots than a side of this die gives at two
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
