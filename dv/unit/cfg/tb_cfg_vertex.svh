// Vertex finder registers and the in-flight rule of the commit

localparam int unsigned PvWeightRegs = 4;

// Compare the vertex fields of one bank with the values of the registers
task automatic check_pv_bank(input int b, input logic [3:0] bin_shift, input logic [2:0] window,
                             input logic [11:0] min_sum, input logic [31:0] weights[PvWeightRegs],
                             input string phase);
  if (cfg_if.bank[b].pv_bin_shift !== bin_shift) begin
    fail($sformatf("%s: bank %0d PV_BIN_SHIFT %0d, expected %0d", phase, b, cfg_if.bank[b].pv_bin_shift,
                   bin_shift));
  end
  if (cfg_if.bank[b].pv_window !== window) begin
    fail($sformatf("%s: bank %0d PV_WINDOW %0d, expected %0d", phase, b, cfg_if.bank[b].pv_window, window));
  end
  if (cfg_if.bank[b].pv_min_sum !== min_sum) begin
    fail($sformatf("%s: bank %0d PV_MIN_SUM %h, expected %h", phase, b, cfg_if.bank[b].pv_min_sum, min_sum));
  end
  for (int m = 0; m < PvWeightRegs; m++) begin
    for (int j = 0; j < 4; j++) begin
      if (cfg_if.bank[b].pv_weight[4*m+j] !== weights[m][8*j+:8]) begin
        fail($sformatf("%s: bank %0d weight of bucket %0d is %h, expected byte %0d of PV_WEIGHT%0d (%h)", phase,
                       b, 4 * m + j, cfg_if.bank[b].pv_weight[4*m+j], j, m, weights[m]));
      end
    end
  end
endtask

// Reset values of the vertex registers from the register map
task automatic pv_reset_values(output logic [3:0] bin_shift, output logic [2:0] window,
                               output logic [11:0] min_sum, output logic [31:0] weights[PvWeightRegs]);
  bin_shift = 4'(reset_value(AddrPvBinShift));
  window = 3'(reset_value(AddrPvWindow));
  min_sum = 12'(reset_value(AddrPvMinSum));
  for (int m = 0; m < PvWeightRegs; m++) weights[m] = reset_value(AddrPvWeight0 + 16'(4 * m));
endtask

// Both banks hold the reset values after a power-on reset
task automatic check_pv_power_on(input string phase);
  logic [3:0] bin_shift;
  logic [2:0] window;
  logic [11:0] min_sum;
  logic [31:0] weights[PvWeightRegs];
  pv_reset_values(bin_shift, window, min_sum, weights);
  for (int b = 0; b < 2; b++) check_pv_bank(b, bin_shift, window, min_sum, weights, phase);
  $display("%s: both banks hold the vertex register reset values, bucket 4m + j in byte j of PV_WEIGHT[m]",
           phase);
endtask

// Clamps at, below and above both ends, after a strobed merge, and in the bank after a commit
task automatic check_pv_ranges();
  logic [31:0] rdata;
  bit err;
  int waits;
  logic [31:0] shift_writes[7] = '{32'd0, 32'd1, 32'd7, 32'd8, 32'd9, 32'd15, 32'hFFFF_FFF8};
  logic [31:0] shift_reads[7] = '{32'd0, 32'd1, 32'd7, 32'd8, 32'd8, 32'd8, 32'd8};
  logic [31:0] window_writes[6] = '{32'd0, 32'd1, 32'd2, 32'd6, 32'd7, 32'hFFFF_FFF8};
  logic [31:0] window_reads[6] = '{32'd1, 32'd1, 32'd2, 32'd6, 32'd7, 32'd1};

  foreach (shift_writes[k]) begin
    write_reg(AddrPvBinShift, shift_writes[k], 1'b0);
    check_reg(AddrPvBinShift, shift_reads[k], 32'hFFFF_FFFF);
  end
  foreach (window_writes[k]) begin
    write_reg(AddrPvWindow, window_writes[k], 1'b0);
    check_reg(AddrPvWindow, window_reads[k], 32'hFFFF_FFFF);
  end

  // Strobed writes, clamped after the merge, and a write without byte 0 that changes nothing
  write_reg(AddrPvBinShift, 32'd3, 1'b0);
  apb(1'b1, AddrPvBinShift, 32'h0000_00FF, 4'b0001, rdata, err, waits);
  if (err) fail("strobed write to PV_BIN_SHIFT failed");
  check_reg(AddrPvBinShift, 32'd8, 32'hFFFF_FFFF);
  apb(1'b1, AddrPvBinShift, 32'hFFFF_FF02, 4'b1110, rdata, err, waits);
  if (err) fail("strobed write to PV_BIN_SHIFT failed");
  check_reg(AddrPvBinShift, 32'd8, 32'hFFFF_FFFF);
  write_reg(AddrPvWindow, 32'd5, 1'b0);
  apb(1'b1, AddrPvWindow, 32'hFFFF_FF00, 4'b0001, rdata, err, waits);
  if (err) fail("strobed write to PV_WINDOW failed");
  check_reg(AddrPvWindow, 32'd1, 32'hFFFF_FFFF);
  apb(1'b1, AddrPvMinSum, 32'h0000_0ABC, 4'b0010, rdata, err, waits);
  if (err) fail("strobed write to PV_MIN_SUM failed");
  check_reg(AddrPvMinSum, 32'h0000_0A20, 32'hFFFF_FFFF);

  // The bank takes the clamped values
  write_reg(AddrPvBinShift, 32'hF, 1'b0);
  write_reg(AddrPvWindow, 32'h0, 1'b0);
  commit_and_wait();
  if (cfg_if.bank[cfg_if.active_bank].pv_bin_shift !== 4'd8) fail("bank PV_BIN_SHIFT not clamped");
  if (cfg_if.bank[cfg_if.active_bank].pv_window !== 3'd1) fail("bank PV_WINDOW not clamped");
  write_reg(AddrPvBinShift, reset_value(AddrPvBinShift), 1'b0);
  write_reg(AddrPvWindow, reset_value(AddrPvWindow), 1'b0);
  write_reg(AddrPvMinSum, reset_value(AddrPvMinSum), 1'b0);
  commit_and_wait();
  commit_and_wait();
  $display("pv ranges: PV_BIN_SHIFT clamped to 0 to 8, PV_WINDOW stores 0 as 1, after strobes and in the bank");
endtask

// Each commit copies the vertex shadows into the bank it makes active and leaves the other bank alone
task automatic check_pv_banks();
  logic [3:0] bin_shift[2];
  logic [2:0] window[2];
  logic [11:0] min_sum[2];
  logic [31:0] weights[2][PvWeightRegs];
  logic [3:0] reset_shift;
  logic [2:0] reset_window;
  logic [11:0] reset_min_sum;
  logic [31:0] reset_weights[PvWeightRegs];
  bit first;

  pv_reset_values(reset_shift, reset_window, reset_min_sum, reset_weights);
  first = !cfg_if.active_bank;
  for (int pass = 0; pass < 2; pass++) begin
    bit target = (pass == 0) ? first : !first;
    bin_shift[target] = 4'($urandom_range(0, 8));
    window[target] = 3'($urandom_range(1, 7));
    min_sum[target] = 12'($urandom);
    write_reg(AddrPvBinShift, 32'(bin_shift[target]), 1'b0);
    write_reg(AddrPvWindow, 32'(window[target]), 1'b0);
    write_reg(AddrPvMinSum, 32'(min_sum[target]), 1'b0);
    for (int m = 0; m < PvWeightRegs; m++) begin
      weights[target][m] = $urandom;
      write_reg(AddrPvWeight0 + 16'(4 * m), weights[target][m], 1'b0);
      check_reg(AddrPvWeight0 + 16'(4 * m), weights[target][m], 32'hFFFF_FFFF);
    end
    check_reg(AddrPvBinShift, 32'(bin_shift[target]), 32'hFFFF_FFFF);
    check_reg(AddrPvWindow, 32'(window[target]), 32'hFFFF_FFFF);
    check_reg(AddrPvMinSum, 32'(min_sum[target]), 32'hFFFF_FFFF);

    // Before the commit the data path still sees the bank it had
    if (pass == 0) begin
      check_pv_bank(int'(first), reset_shift, reset_window, reset_min_sum, reset_weights, "pv banks");
    end
    commit_and_wait();
    if (cfg_if.active_bank !== target) fail("pv banks: commit made the wrong bank active");
    check_pv_bank(int'(target), bin_shift[target], window[target], min_sum[target], weights[target],
                  "pv banks");
  end
  check_pv_bank(int'(first), bin_shift[first], window[first], min_sum[first], weights[first], "pv banks");

  // Back to the reset values in both banks
  write_reg(AddrPvBinShift, 32'(reset_shift), 1'b0);
  write_reg(AddrPvWindow, 32'(reset_window), 1'b0);
  write_reg(AddrPvMinSum, 32'(reset_min_sum), 1'b0);
  for (int m = 0; m < PvWeightRegs; m++) write_reg(AddrPvWeight0 + 16'(4 * m), reset_weights[m], 1'b0);
  commit_and_wait();
  commit_and_wait();
  for (int b = 0; b < 2; b++) check_pv_bank(b, reset_shift, reset_window, reset_min_sum, reset_weights, "pv banks");
  $display("pv banks: two commits copy the vertex shadows into each bank in turn, the other bank is kept");
endtask

// Expect the in-flight counts of both banks
task automatic expect_in_flight(input int bank0, input int bank1, input string step);
  if (dut.u_bank.in_flight_q[0] != 6'(bank0) || dut.u_bank.in_flight_q[1] != 6'(bank1)) begin
    fail($sformatf("%s: %0d and %0d events in flight, expected %0d and %0d", step, dut.u_bank.in_flight_q[0],
                   dut.u_bank.in_flight_q[1], bank0, bank1));
  end
endtask

// A sent trailer and a drop that end in one cycle both leave the count of their bank
task automatic check_two_endings();
  bit old_bank;
  bit new_bank;

  // Two events of the active bank, then a commit moves away from it
  expect_in_flight(0, 0, "two endings, start");
  old_bank = cfg_if.active_bank;
  new_bank = !old_bank;
  repeat (2) event_in(old_bank);
  commit_and_wait();

  // The commit back waits for both events of the old bank
  write_reg(AddrCtrl, 32'h2, 1'b0);
  repeat (8) @(posedge clk);
  #1;
  if (cfg_if.active_bank !== new_bank) fail("two endings: commit into a bank with events in flight switched");
  check_reg(AddrStatus, 32'h2 | (32'(new_bank) << 2), 32'h7);

  // Sent trailer and drop of the old bank in one cycle: counted at this edge, copy two edges later
  event_out_and_drop(old_bank, old_bank, 1'b0, 1'b0);
  expect_in_flight(0, 0, "two endings, same bank");
  if (cfg_if.active_bank !== new_bank) fail("two endings: bank switched before the drain was counted");
  @(posedge clk);
  #1;
  if (cfg_if.active_bank !== new_bank) fail("two endings: bank switched one edge after the drain");
  @(posedge clk);
  #1;
  if (cfg_if.active_bank !== old_bank) fail("two endings: bank did not switch two edges after both endings");
  check_reg(AddrStatus, 32'(old_bank) << 2, 32'h7);

  // Three events, two end together and an event opens in the same cycle
  repeat (3) event_in(new_bank);
  event_out_and_drop(new_bank, new_bank, 1'b1, new_bank);
  if (new_bank) expect_in_flight(0, 2, "two endings with an opening");
  else expect_in_flight(2, 0, "two endings with an opening");
  write_reg(AddrCtrl, 32'h2, 1'b0);
  repeat (8) @(posedge clk);
  #1;
  if (cfg_if.active_bank !== old_bank) fail("two endings: commit switched with two events in flight");
  event_out(new_bank, 1'b0);
  event_out(new_bank, 1'b1);
  repeat (2) @(posedge clk);
  #1;
  if (cfg_if.active_bank !== new_bank) fail("two endings: commit did not follow the last ending");

  // One event in each bank, a sent trailer of one and a drop of the other in one cycle
  event_in(1'b0);
  event_in(1'b1);
  expect_in_flight(1, 1, "two endings, one per bank");
  event_out_and_drop(1'b0, 1'b1, 1'b0, 1'b0);
  expect_in_flight(0, 0, "two endings, sent bank 0 and dropped bank 1");
  event_in(1'b0);
  event_in(1'b1);
  event_out_and_drop(1'b1, 1'b0, 1'b0, 1'b0);
  expect_in_flight(0, 0, "two endings, sent bank 1 and dropped bank 0");
  commit_and_wait();
  commit_and_wait();
  $display("two endings: a sent trailer and a drop in one cycle each end an event, in one bank or in both");
endtask
