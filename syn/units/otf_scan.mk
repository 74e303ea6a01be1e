# Scan unit

# Column count, 8 for layout and 32 for the full build
NUM_COLS ?= 8
export VERILOG_TOP_PARAMS = NUM_COLS $(NUM_COLS)

# No macros, so 30 % leaves the padded cells about half of the core
export CORE_UTILIZATION = 30

# Events and hit store reads on the left, bins on top, slots and candidates on
# the right, each facing its neighbour
export OTF_PINS_LEFT = ev_valid ev_ready ev_rec fill_release_valid fill_release_buf hs_en hs_hbuf hs_addr \
  hs_data
export OTF_PINS_TOP = bin_fill_done bin_fill_buf bin_fill_bin_full bin_rd_en bin_rd_buf bin_rd_row \
  bin_rd_data bin_clr_en bin_clr_buf bin_clr_row
export OTF_PINS_RIGHT = slot_start_valid slot_start_ready slot_start_rec slot_start_drop slot_start_slot \
  slot_done_valid slot_done_ready slot_done_slot slot_done_count slot_done_flags cand_valid cand_ready \
  cand_beat
export OTF_PINS_BOTTOM = rst_n cfg_majority stat idle

# The bin ports alone take more slots than one pin layer gives on the top side
# of this die, so pins go on two layers each way, as in otf_cfg
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
