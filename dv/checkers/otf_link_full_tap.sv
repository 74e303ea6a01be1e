// Link FIFO discards for the top-level testbench

// verilator lint_off UNUSEDSIGNAL
module otf_link_full_tap
  import otf_pkg::*;
(
    input stat_t stat
);

  initial tb_top_pkg::link_full_tapped = 1'b1;

  always_comb tb_top_pkg::link_full_pulses = stat.link_full;

endmodule
// verilator lint_on UNUSEDSIGNAL
