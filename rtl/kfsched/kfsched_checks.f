rtl/kfsched/otf_kfsched_checks.sv
rtl/kfsched/otf_kfsched_lane_checks.sv
rtl/kfsched/otf_kfsched_fifo_checks.sv
