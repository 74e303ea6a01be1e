rtl/kfsched/otf_kfsched_pkg.sv
rtl/kfsched/otf_kfsched_order.sv
rtl/kfsched/otf_kfsched_admit.sv
rtl/kfsched/otf_kfsched_ctx.sv
rtl/kfsched/otf_kfsched_decide.sv
rtl/kfsched/otf_kfsched_best4.sv
rtl/kfsched/otf_kfsched_fifo.sv
rtl/kfsched/otf_kfsched_lane.sv
rtl/kfsched/otf_kfsched_out.sv
rtl/kfsched/otf_kfsched.sv
