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

# Hold is repaired by the flow on estimated wires before routing and again on
# extracted wires after routing (scripts/syn.sh eco otf_ingress). On the macro
# write-data nets of the link inputs the estimate before routing gave up to
# 135 ps more delay than the routed layout timed without its wires, as the
# sign-off then did. A margin of that size before routing cost 30 % of the area
# and more router memory than a layout may take here, so the gap is closed
# after routing instead.

# The link inputs reach the FIFO macros' write data through hold buffers at
# both ends of their logic, and with the shared 50 ps of hold margin the
# routed unit missed WC setup by 13 ps while keeping 22 ps of BC hold
export HOLD_SLACK_MARGIN = 35
