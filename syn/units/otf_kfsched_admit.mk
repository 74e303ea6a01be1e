# Scheduler admission

# Laid out in parts of the scheduler at 64 entries (NUM_ENTRIES) instead of the
# 256 of the product. Each of the six lanes then holds 11 or 10 entries instead
# of 43 or 42 and still has up to 32,565 cells, so admission, every lane and
# the output arbiter are parts of their own.

# No macros, so 30 % leaves the padded cells about half of the core
export CORE_UTILIZATION = 30

# Candidates from the scan on the left, the lanes and the output part on the right
export OTF_PINS_LEFT = cand_valid cand_ready cand_beat
export OTF_PINS_RIGHT = choose_lanes commit_lanes commit commit_hits lane_issue lane_refit lane_refit_steps \
  release_valid release_lane leave_valid leave_slot
export OTF_PINS_BOTTOM = rst_n admit_idle

# Place pins one track apart instead of the placer's two, because the ports
# between parts take more slots than a side of this die gives at two
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
