# Whole block constraints

set clock_insertion 400
set clock_insertion_spread 140
source $::env(OTF_SDC_DIR)/otf_clock.sdc

# Block ports, each with 625 ps outside the block
input_budget 625 {rst_n presetn link_tdata link_tvalid link_tlast trk_tready psel penable pwrite
  paddr pwdata pstrb pprot}
output_budget 625 {link_tready trk_tdata trk_tvalid trk_tlast pready prdata pslverr}

# Sideband links, registered on the way in and gated by reset-done on the way out
input_budget 625 {sb_rx_tdata sb_rx_tvalid sb_rx_tlast}
output_budget 625 {sb_tx_tdata sb_tx_tvalid sb_tx_tlast}

check_budgets
