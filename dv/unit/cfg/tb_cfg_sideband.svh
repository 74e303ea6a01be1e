// Sideband registers and counters

localparam int unsigned SbRegs = 6;
localparam logic [15:0] SbAddrs[SbRegs] = '{
    AddrSbCtrl, AddrSbTimeout, AddrSbTolQopt, AddrSbTolPhi0, AddrSbTolCot, AddrSbTolZ0
};
localparam string SbNames[SbRegs] = '{
    "SB_CTRL", "SB_TIMEOUT", "SB_TOL_QOPT", "SB_TOL_PHI0", "SB_TOL_COT", "SB_TOL_Z0"
};

// Sideband fields of one bank in register order
function automatic logic [31:0] sb_bank_field(input int b, input int k);
  unique case (k)
    0: return 32'(cfg_if.bank[b].sb_enable);
    1: return 32'(cfg_if.bank[b].sb_timeout);
    2: return 32'(cfg_if.bank[b].sb_tol_qopt);
    3: return 32'(cfg_if.bank[b].sb_tol_phi0);
    4: return 32'(cfg_if.bank[b].sb_tol_cot);
    default: return 32'(cfg_if.bank[b].sb_tol_z0);
  endcase
endfunction

// Compare the sideband fields of one bank with register values
task automatic check_sb_bank(input int b, input logic [31:0] values[SbRegs], input string phase);
  for (int k = 0; k < SbRegs; k++) begin
    if (sb_bank_field(b, k) !== values[k]) begin
      fail($sformatf("%s: bank %0d %s is %h, expected %h", phase, b, SbNames[k], sb_bank_field(b, k),
                     values[k]));
    end
  end
endtask

function automatic void sb_reset_values(output logic [31:0] values[SbRegs]);
  for (int k = 0; k < SbRegs; k++) values[k] = reset_value(SbAddrs[k]);
endfunction

// Both banks hold the reset values after a power-on reset
task automatic check_sb_power_on(input string phase);
  logic [31:0] values[SbRegs];
  sb_reset_values(values);
  for (int b = 0; b < 2; b++) check_sb_bank(b, values, phase);
  $display("%s: both banks hold the sideband register reset values", phase);
endtask

// Write one register with a byte strobe and expect no error
task automatic write_strobed(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb);
  logic [31:0] rdata;
  bit err;
  int waits;
  apb(1'b1, addr, data, strb, rdata, err, waits);
  if (err) fail($sformatf("strobed write %h = %h with strobe %b failed", addr, data, strb));
  if (waits != 1) fail($sformatf("strobed write %h took %0d wait states", addr, waits));
endtask

// Every byte pattern on every sideband shadow, merged and then clamped
task automatic check_sb_strobes();
  for (int k = 0; k < SbRegs; k++) begin
    int r = reg_index[int'(SbAddrs[k])];
    logic [31:0] value = stored_value(r, 32'h0);
    write_reg(SbAddrs[k], 32'h0, 1'b0);
    check_reg(SbAddrs[k], value, 32'hFFFF_FFFF);
    for (int pass = 0; pass < 2; pass++) begin
      for (int strb = 0; strb < 16; strb++) begin
        logic [31:0] data = (pass == 0) ? $urandom : 32'h0;
        write_strobed(SbAddrs[k], data, 4'(strb));
        for (int b = 0; b < 4; b++) if (strb[b]) value[b*8+:8] = data[b*8+:8];
        value = stored_value(r, value);
        check_reg(SbAddrs[k], value, 32'hFFFF_FFFF);
      end
    end
    write_reg(SbAddrs[k], reg_reset[r], 1'b0);
  end
  $display("strobes: every byte pattern of random and zero data on SB_CTRL, SB_TIMEOUT and the four tolerances");
endtask

// SB_TIMEOUT stores 0 as 1, also when a strobed merge or the bits above the field make it 0
task automatic check_sb_timeout_clamp();
  logic [31:0] writes[9] = '{32'h0, 32'h1, 32'h2, 32'h80, 32'hFF, 32'h100, 32'h101, 32'h1FE, 32'hFFFF_FFFF};
  logic [31:0] reads[9] = '{32'h1, 32'h1, 32'h2, 32'h80, 32'hFF, 32'h1, 32'h1, 32'hFE, 32'hFF};
  int r = reg_index[int'(AddrSbTimeout)];
  if (reg_rw[r] != 32'hFF || reg_low[r] != 32'd1 || reg_high[r] != 32'd255) begin
    fail($sformatf("SB_TIMEOUT field %h and range %0d to %0d in the map, expected 7:0 and 1 to 255", reg_rw[r],
                   reg_low[r], reg_high[r]));
  end
  foreach (writes[k]) begin
    write_reg(AddrSbTimeout, writes[k], 1'b0);
    check_reg(AddrSbTimeout, reads[k], 32'hFFFF_FFFF);
  end

  // Strobed writes whose merged field is 0, and strobes that leave the field alone
  write_reg(AddrSbTimeout, 32'h5A, 1'b0);
  write_strobed(AddrSbTimeout, 32'hFFFF_FF00, 4'b0001);
  check_reg(AddrSbTimeout, 32'h1, 32'hFFFF_FFFF);
  write_reg(AddrSbTimeout, 32'h5A, 1'b0);
  write_strobed(AddrSbTimeout, 32'h0000_0000, 4'b1110);
  check_reg(AddrSbTimeout, 32'h5A, 32'hFFFF_FFFF);
  write_strobed(AddrSbTimeout, 32'h0000_0000, 4'b0000);
  check_reg(AddrSbTimeout, 32'h5A, 32'hFFFF_FFFF);
  write_strobed(AddrSbTimeout, 32'hFFFF_FF80, 4'b0001);
  check_reg(AddrSbTimeout, 32'h80, 32'hFFFF_FFFF);

  // The bank takes the clamped value
  write_reg(AddrSbTimeout, 32'h0, 1'b0);
  commit_and_wait();
  if (cfg_if.bank[cfg_if.active_bank].sb_timeout !== SbTimeoutW'(1)) fail("bank SB_TIMEOUT not clamped");
  write_reg(AddrSbTimeout, reset_value(AddrSbTimeout), 1'b0);
  commit_and_wait();
  commit_and_wait();
  $display("sb timeout: 0, 0x100 and a merged 0 stored as 1, bits above the field ignored, 1 in the bank");
endtask

// Each commit copies the sideband shadows into the bank it makes active and leaves the other bank alone
task automatic check_sb_banks();
  logic [31:0] values[2][SbRegs];
  logic [31:0] reset_values[SbRegs];
  bit first;

  sb_reset_values(reset_values);
  first = !cfg_if.active_bank;
  for (int pass = 0; pass < 2; pass++) begin
    bit target = (pass == 0) ? first : !first;
    for (int k = 0; k < SbRegs; k++) begin
      int r = reg_index[int'(SbAddrs[k])];
      logic [31:0] data = $urandom;
      if (k == 0) data[1:0] = 2'(pass + 1);
      values[target][k] = stored_value(r, data);
      write_reg(SbAddrs[k], data, 1'b0);
      check_reg(SbAddrs[k], values[target][k], 32'hFFFF_FFFF);
    end

    // Before the commit the data path still sees the bank it had
    if (pass == 0) check_sb_bank(int'(first), reset_values, "sb banks");
    commit_and_wait();
    if (cfg_if.active_bank !== target) fail("sb banks: commit made the wrong bank active");
    check_sb_bank(int'(target), values[target], "sb banks");
  end
  check_sb_bank(int'(first), values[first], "sb banks");

  // Back to the reset values in both banks
  for (int k = 0; k < SbRegs; k++) write_reg(SbAddrs[k], reset_values[k], 1'b0);
  commit_and_wait();
  commit_and_wait();
  for (int b = 0; b < 2; b++) check_sb_bank(b, reset_values, "sb banks");
  $display("sb banks: two commits copy LO_EN, HI_EN, SB_TIMEOUT and the tolerances into each bank in turn");
endtask

// Sideband pulses alone, with both sides in one cycle, and saturation
task automatic check_sb_counters();
  stat_t s;
  write_reg(AddrCtrl, 32'h4, 1'b0);
  foreach (exp_count[addr]) exp_count[addr] = 0;

  // Each side alone, then both sides together, for every per-side counter
  for (int n = 0; n < 12; n++) begin
    logic [1:0] sides = 2'(n % 4);
    s = '0;
    s.sb_removed = (n % 3 != 0);
    s.sb_missing = sides;
    s.sb_rx_bad = 2'(n / 4 + 1);
    s.sb_rx_lost = ~sides;
    pulse_stat(s);
    exp_count[AddrSbRemoved] += int'(s.sb_removed);
    exp_count[AddrSbMissing] += $countones(s.sb_missing);
    exp_count[AddrSbRxBad] += $countones(s.sb_rx_bad);
    exp_count[AddrSbRxLost] += $countones(s.sb_rx_lost);
  end

  // Pulses in back-to-back cycles
  s = '0;
  s.sb_removed = 1'b1;
  s.sb_missing = 2'b11;
  s.sb_rx_bad = 2'b11;
  s.sb_rx_lost = 2'b11;
  #1 cfg_if.stat = s;
  repeat (3) @(posedge clk);
  #1 cfg_if.stat = '0;
  exp_count[AddrSbRemoved] += 3;
  exp_count[AddrSbMissing] += 6;
  exp_count[AddrSbRxBad] += 6;
  exp_count[AddrSbRxLost] += 6;
  repeat (2) @(posedge clk);

  // Every counter, so a pulse that reaches the wrong counter shows
  foreach (exp_count[addr]) check_reg(16'(addr), 32'(exp_count[addr]), 32'hFFFF_FFFF);
  $display("sb counters: SB_REMOVED = %0d, SB_MISSING = %0d, SB_RX_BAD = %0d, SB_RX_LOST = %0d, other counters 0",
           exp_count[AddrSbRemoved], exp_count[AddrSbMissing], exp_count[AddrSbRxBad], exp_count[AddrSbRxLost]);

  // Two sides at one below the top saturate
  force dut.u_counters.count_q[otf_cfg_pkg::CntSbRemoved] = 32'hFFFF_FFFE;
  force dut.u_counters.count_q[otf_cfg_pkg::CntSbMissing] = 32'hFFFF_FFFE;
  force dut.u_counters.count_q[otf_cfg_pkg::CntSbRxBad] = 32'hFFFF_FFFE;
  force dut.u_counters.count_q[otf_cfg_pkg::CntSbRxLost] = 32'hFFFF_FFFD;
  @(posedge clk);
  release dut.u_counters.count_q[otf_cfg_pkg::CntSbRemoved];
  release dut.u_counters.count_q[otf_cfg_pkg::CntSbMissing];
  release dut.u_counters.count_q[otf_cfg_pkg::CntSbRxBad];
  release dut.u_counters.count_q[otf_cfg_pkg::CntSbRxLost];
  s = '0;
  s.sb_missing = 2'b11;
  s.sb_rx_bad = 2'b11;
  s.sb_rx_lost = 2'b11;
  pulse_stat(s);
  repeat (2) @(posedge clk);
  check_reg(AddrSbRemoved, 32'hFFFF_FFFE, 32'hFFFF_FFFF);
  check_reg(AddrSbMissing, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
  check_reg(AddrSbRxBad, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
  check_reg(AddrSbRxLost, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
  s.sb_removed = 1'b1;
  repeat (2) pulse_stat(s);
  repeat (2) @(posedge clk);
  for (int k = 0; k < 4; k++) check_reg(AddrSbRemoved + 16'(4 * k), 32'hFFFF_FFFF, 32'hFFFF_FFFF);

  // Clear
  write_reg(AddrCtrl, 32'h4, 1'b0);
  foreach (exp_count[addr]) check_reg(16'(addr), 32'h0, 32'hFFFF_FFFF);
  $display("sb counters: both sides in one cycle count 2, the per-side counters saturate, CLEAR_COUNTERS clears");
endtask
