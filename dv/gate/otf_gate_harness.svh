// Gate-level reset harness

localparam int ResetCycles = 16;
// Let a testbench check for longer than the default
`ifndef OTF_GATE_CHECK_CYCLES
`define OTF_GATE_CHECK_CYCLES 32
`endif
localparam int CheckCycles = `OTF_GATE_CHECK_CYCLES;
localparam int MaxBits = 8192;
localparam realtime HalfPeriod = 1.0415ns;

`include "otf_gate_defaults.svh"

logic clk;
logic rst_n;
logic presetn;
int unsigned unknown_count;

// Run the clock
initial begin
  clk = 1'b0;
  forever #(HalfPeriod) clk = ~clk;
end

// Report an output with any bit that is not 0 or 1
task automatic check_known(input string name, input logic [MaxBits-1:0] value);
  int unknown_bits;
  if (^value !== 1'bx) return;
  unknown_bits = 0;
  for (int bit_index = 0; bit_index < MaxBits; bit_index++) begin
    if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) unknown_bits++;
  end
  $display("gate: FAIL %s has %0d unknown bits at %0t", name, unknown_bits, $time);
  unknown_count++;
endtask

// Bank bits of the status vector
// They select the bank of a pulse and come from data registers that are not reset, so they are left out.
function automatic otf_pkg::stat_t stat_qualifiers();
  otf_pkg::stat_t bits;
  bits = '0;
  bits.event_in_bank = 1'b1;
  bits.event_out_bank = 1'b1;
  bits.event_drop_bank = 1'b1;
  return bits;
endfunction

// Stop on a netlist built at another size
task automatic expect_bits(input string name, input int bits, input int expected);
  if (bits != expected) begin
    $display("gate: FAIL %s has %0d bits, expected %0d", name, bits, expected);
    $finish;
  end
endtask

// Hold both resets, release them, then sample every cycle
initial begin
  unknown_count = 0;
  rst_n = 1'b0;
  presetn = 1'b0;
  $display("gate: holding reset for %0d cycles", ResetCycles);
  repeat (ResetCycles) @(posedge clk);
  #(HalfPeriod / 2);
  rst_n = 1'b1;
  presetn = 1'b1;
  $display("gate: reset released, checking outputs for %0d cycles", CheckCycles);

  // Stop at the first cycle with an unknown output
  for (int cycle = 0; cycle < CheckCycles && unknown_count == 0; cycle++) begin
    @(negedge clk);
    check_controls();
  end

  if (unknown_count == 0) $display("gate: PASS every control output known after reset");
  else $display("gate: FAIL %0d unknown control outputs", unknown_count);
  $finish;
end
