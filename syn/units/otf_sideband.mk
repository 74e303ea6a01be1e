# Sideband unit

# The event buffer, the receive FIFOs and the lists of sent tracks are macros
export CORE_UTILIZATION = 30

# Words from egress on the left, words to the vertex finder on the right, and
# the sideband links of the block at the top
export OTF_PINS_LEFT = in_valid in_ready in_word in_bank
export OTF_PINS_RIGHT = out_valid out_ready out_word out_bank
export OTF_PINS_TOP = tx_data tx_valid tx_last rx_data rx_valid rx_last
export OTF_PINS_BOTTOM = rst_n cfg_sb_enable cfg_sb_timeout cfg_sb_tol_qopt cfg_sb_tol_phi0 cfg_sb_tol_cot \
  cfg_sb_tol_z0 stat idle
