# Sideband core

# The sideband unit is laid out as this core and the match of each side
# (otf_sideband_match_lo and otf_sideband_match_hi), because the detailed
# router ran out of memory on the whole unit

# The event buffer, the receive FIFOs and the lists of sent tracks are macros
export CORE_UTILIZATION = 30

# Words from egress on the left, words to the vertex finder on the right, the
# sideband links and the upper match at the top, and the lower match at the
# bottom. The held tracks of each side (2,048 bits) need more than the 1,667
# pin slots of one edge, so they are left to the pin placer.
export OTF_PINS_LEFT = in_valid in_ready in_word in_bank list_index tol_qopt tol_phi0 tol_cot tol_z0
export OTF_PINS_RIGHT = out_valid out_ready out_word out_bank
export OTF_PINS_TOP = tx_data tx_valid tx_last rx_data rx_valid rx_last list_valid_hi list_beat_hi \
  hold_count_hi match_valid_hi match_index_hi match_hit_hi match_theirs_hi
export OTF_PINS_BOTTOM = rst_n cfg_sb_enable cfg_sb_timeout cfg_sb_tol_qopt cfg_sb_tol_phi0 cfg_sb_tol_cot \
  cfg_sb_tol_z0 stat idle list_valid_lo list_beat_lo hold_count_lo match_valid_lo match_index_lo \
  match_hit_lo match_theirs_lo
