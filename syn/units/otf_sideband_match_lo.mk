# Sideband lower-side match

# The sideband unit is laid out as otf_sideband_core and the match of each
# side, because the detailed router ran out of memory on the whole unit
export CORE_UTILIZATION = 30

# Own tracks and tolerances from the core on the left, and the results back to
# the core on the right. The held tracks (2,048 bits) need more than the 1,283
# pin slots of one edge, so they are left to the pin placer.
export OTF_PINS_LEFT = in_valid in_beat in_index tol_qopt tol_phi0 tol_cot tol_z0
export OTF_PINS_RIGHT = out_valid out_index out_match out_theirs
export OTF_PINS_TOP = hold_count
export OTF_PINS_BOTTOM = rst_n
