# Egress unit

# The utilization counts the macros but not their halos, and 30 % left room
# for the standard cells beside 16 macros and their halos in the earlier runs
export CORE_UTILIZATION = 30

# The fake RAMs bring every signal pin out on M4 along one edge (212 pins in
# 33.6 um on fakeregfile_128x64). A 5 um halo leaves at least 10 um between a
# pin edge and the next macro. Three quarters of the violations of the first
# routing pass were on M2 among the standard cells and 4 % on M4, with 5 um as
# with 2 um, so the halo is not what limits routing here. The platform's 10 um
# did not leave room for the standard cells at 40 % utilization.
export MACRO_PLACE_HALO = 5 5

# Slots and retirements come from the left, and the track stream leaves on the
# right, so that no port net crosses the unit
export OTF_PINS_LEFT = slot_start_valid slot_start_ready slot_start_rec slot_start_drop slot_start_slot \
  slot_done_valid slot_done_ready slot_done_slot slot_done_count slot_done_flags ret_valid ret_ready \
  ret_ret
export OTF_PINS_RIGHT = out_valid out_word out_bank out_ready
export OTF_PINS_BOTTOM = rst_n stat idle
