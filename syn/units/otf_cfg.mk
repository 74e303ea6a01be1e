# Configuration unit

# The two configuration banks are read whole every cycle, so they stay flops.
# The flow's memory guard counts them as one 2 x 3784 array.
export SYNTH_MEMORY_MAX_BITS = 8192

# No macros, so 30 % leaves the padded cells about half of the core
export CORE_UTILIZATION = 30

# Both banks leave the unit as ports, about 8,100 pins in all, more than one
# pin layer per side can take on a die of this size. Pins go on two layers
# each way, and only the APB side is fixed.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export OTF_PINS_LEFT = presetn apb_rst_done psel penable pwrite paddr pwdata pstrb pprot pready prdata \
  pslverr
