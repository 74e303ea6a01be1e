# Scheduler output

# Laid out in parts of the scheduler at 64 entries (NUM_ENTRIES) instead of the
# 256 of the product. Each of the six lanes then holds 11 or 10 entries instead
# of 43 or 42 and still has up to 32,565 cells, so admission, every lane and
# the output arbiter are parts of their own.
# This part also holds the few registers and gates of otf_kfsched itself.

# The six tracks from the lanes (6,726 pins) need a longer edge than the
# cells would give the die at 30 %
export CORE_UTILIZATION = 20

# The lanes' tracks on whichever side has room, their other signals at the
# bottom, admission on the left, the refit stage on the right
export OTF_PINS_BOTTOM = lane_valid lane_ready cmd_valid cmd_entry cmd_refit cmd_drop lane_release lane_idle
export OTF_PINS_LEFT = release_valid release_lane leave_valid leave_slot admit_idle
export OTF_PINS_RIGHT = track_valid track_ready track_trk refit_valid refit_cmd
export OTF_PINS_TOP = rst_n idle

# More pins than one layer gives on a side of this die, as in otf_scan
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Place pins one track apart instead of the placer's two, because the ports
# between parts take more slots than a side of this die gives at two
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
