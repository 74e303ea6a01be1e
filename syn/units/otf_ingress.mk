# Ingress unit

# 24 macros of the same kind as in egress, at the utilization that placed there
export CORE_UTILIZATION = 30

# Same macros and pin edges as in egress (see otf_egress.mk)
export MACRO_PLACE_HALO = 5 5

# Links from the left, lanes and events to the right, configuration below
export OTF_PINS_LEFT = link_tdata link_valid link_tlast
export OTF_PINS_RIGHT = lane_valid lane_hit lane_hbuf lane_bank lane_eoe ev_valid ev_ready ev_rec \
  fill_hold fill_ready fill_release_valid fill_release_buf
export OTF_PINS_BOTTOM = rst_n cfg_enable cfg_active_bank cfg_blk_layer cfg_link_enable cfg_marker_timeout \
  stat idle

# Keep less hold margin than the other units. The link inputs reach the FIFO
# macros' write data through hold buffers at both ends of their logic, and with
# the shared 50 ps the routed unit missed WC setup by 13 ps while keeping 22 ps
# of BC hold. A hold miss left after routing goes to the hold ECO
# (scripts/syn.sh eco otf_ingress).
export HOLD_SLACK_MARGIN = 35
