// Commit, counter and reset tests

// Expected counts by counter address
int exp_count[int];

function automatic logic [31:0] reset_value(input logic [15:0] addr);
  return reg_reset[reg_index[int'(addr)]];
endfunction

// COMMIT waits for the inactive bank to drain
task automatic check_commit();
  logic [31:0] qopt_default = reset_value(AddrQoptCut);
  repeat (3) event_in(1'b0);
  write_reg(AddrQoptCut, 32'h1111, 1'b0);
  write_reg(AddrCtrl, 32'h2, 1'b0);
  if (cfg_if.active_bank !== 1'b0) fail("commit switched before its second edge");
  @(posedge clk);
  #1;
  if (cfg_if.active_bank !== 1'b1) fail("commit into an empty bank did not switch at its second edge");
  if (cfg_if.bank[1].qopt_cut !== 16'h1111 || cfg_if.bank[0].qopt_cut !== 16'(qopt_default)) begin
    fail("first commit copied the wrong values");
  end
  check_reg(AddrStatus, 32'h4, 32'h7);

  // Bank 0 still has three events in flight
  repeat (2) event_in(1'b1);
  write_reg(AddrQoptCut, 32'h2222, 1'b0);
  write_reg(AddrCtrl, 32'h2, 1'b0);
  check_reg(AddrStatus, 32'h6, 32'h7);
  write_reg(AddrQoptCut, 32'h3333, 1'b0);
  write_reg(AddrCtrl, 32'h2, 1'b0);
  event_out(1'b0, 1'b0);
  event_out(1'b0, 1'b0);
  repeat (4) @(posedge clk);
  check_reg(AddrStatus, 32'h6, 32'h7);
  if (cfg_if.bank[0].qopt_cut !== 16'(qopt_default)) fail("bank 0 changed with events in flight");

  // The last drop drains it: count at this edge, decision in the next cycle, copy at the edge after
  event_out(1'b0, 1'b1);
  if (cfg_if.active_bank !== 1'b1) fail("bank switched before the drain was counted");
  @(posedge clk);
  #1;
  if (cfg_if.active_bank !== 1'b1) fail("bank switched one edge after the drain");
  @(posedge clk);
  #1;
  if (cfg_if.active_bank !== 1'b0) fail("bank did not switch two edges after the drain");
  if (cfg_if.bank[0].qopt_cut !== 16'h3333) fail("pending commit did not take the latest shadow");
  if (cfg_if.bank[1].qopt_cut !== 16'h1111) fail("the old active bank changed");
  check_reg(AddrStatus, 32'h0, 32'h7);
  repeat (2) event_out(1'b1, 1'b0);

  // Two commits back to back are six cycles apart at least
  begin
    int first_copy;
    int gap;
    write_reg(AddrCtrl, 32'h2, 1'b0);
    @(posedge clk);
    #1;
    if (cfg_if.active_bank !== 1'b1) fail("commit into a drained bank did not switch");
    first_copy = cycle;
    write_reg(AddrCtrl, 32'h2, 1'b0);
    while (cfg_if.active_bank !== 1'b0) begin
      @(posedge clk);
      #1;
      if (cycle - first_copy > 20) fail("second commit never switched");
    end
    gap = cycle - first_copy;
    if (gap < 6) fail($sformatf("two copies only %0d cycles apart", gap));
    $display("commit: back-to-back copies %0d cycles apart", gap);
  end
  $display("commit: immediate switch into an empty bank, pending while three events drain, latest shadow copied");
endtask

// Pulse every counter source and read the counters back
task automatic check_counters();
  stat_t s;
  int count_regs = 0;
  for (int r = 0; r < reg_count; r++) begin
    if (reg_addr[r] >= int'(AddrEventsIn) && reg_addr[r] < int'(AddrCounterEnd)) begin
      exp_count[reg_addr[r]] = 0;
      count_regs++;
    end
  end
  if (count_regs != otf_cfg_pkg::NumCounters) begin
    fail($sformatf("%0d counters in the register document, %0d in the design", count_regs,
                   otf_cfg_pkg::NumCounters));
  end
  write_reg(AddrCtrl, 32'h4, 1'b0);
  for (int n = 0; n < 6; n++) begin
    s = '0;
    s.event_in = 1'b1;
    s.event_in_bank = 1'b1;
    s.wrong_layer = (n < 1);
    s.hit_cap = (n < 2);
    s.marker_timeout = (n < 3);
    s.tag_mismatch = (n < 4);
    s.tag_jump = (n < 5);
    s.bin_full = (n < 6);
    s.cand_cap = (n < 2);
    s.trailer_lost = (n < 3);
    s.sat_track = (n < 4);
    s.refit = (n < 5);
    s.refit_reject = (n % 2 == 1);
    s.event_vertex = (n != 2);
    s.bad_hit = NumLinks'($urandom);
    s.stale_marker = NumLinks'($urandom);
    s.link_full = NumLinks'($urandom);
    s.bad_marker = NumLinks'($urandom);
    pulse_stat(s);
    exp_count[16'h0100]++;
    exp_count[16'h010C] += int'(s.wrong_layer);
    exp_count[16'h0110] += int'(s.hit_cap);
    exp_count[16'h0114] += int'(s.marker_timeout);
    exp_count[16'h0118] += int'(s.tag_mismatch);
    exp_count[16'h011C] += int'(s.tag_jump);
    exp_count[16'h0120] += int'(s.bin_full);
    exp_count[16'h0124] += int'(s.cand_cap);
    exp_count[16'h0128] += int'(s.trailer_lost);
    exp_count[16'h012C] += int'(s.sat_track);
    exp_count[16'h0130] += $countones(s.bad_hit);
    exp_count[16'h0134] += $countones(s.stale_marker);
    exp_count[AddrRefits] += int'(s.refit);
    exp_count[AddrRefitRejected] += int'(s.refit_reject);
    exp_count[AddrVertices] += int'(s.event_vertex);
    for (int i = 0; i < NumLinks; i++) begin
      exp_count[16'h0140+4*i] += int'(s.link_full[i]);
      exp_count[16'h0180+4*i] += int'(s.bad_marker[i]);
    end
  end

  // Refit pulses alone, then together
  for (int n = 0; n < 3; n++) begin
    s = '0;
    s.refit = (n != 1);
    s.refit_reject = (n != 0);
    pulse_stat(s);
    exp_count[AddrRefits] += int'(s.refit);
    exp_count[AddrRefitRejected] += int'(s.refit_reject);
  end
  repeat (4) event_out(1'b1, 1'b0);
  repeat (2) event_out(1'b1, 1'b1);
  exp_count[16'h0104] = 4;
  exp_count[16'h0108] = 2;
  repeat (2) @(posedge clk);
  foreach (exp_count[addr]) check_reg(16'(addr), 32'(exp_count[addr]), 32'hFFFF_FFFF);
  $display("counters: REFITS = %0d, REFIT_REJECTED = %0d and VERTICES = %0d after their pulses",
           exp_count[AddrRefits], exp_count[AddrRefitRejected], exp_count[AddrVertices]);

  // Saturation from just below the top
  force dut.u_counters.count_q[otf_cfg_pkg::CntBadHit] = 32'hFFFF_FFF8;
  force dut.u_counters.count_q[otf_cfg_pkg::CntRefits] = 32'hFFFF_FFFE;
  force dut.u_counters.count_q[otf_cfg_pkg::CntRefitRejected] = 32'hFFFF_FFFD;
  force dut.u_counters.count_q[otf_cfg_pkg::CntVertices] = 32'hFFFF_FFFE;
  @(posedge clk);
  release dut.u_counters.count_q[otf_cfg_pkg::CntBadHit];
  release dut.u_counters.count_q[otf_cfg_pkg::CntRefits];
  release dut.u_counters.count_q[otf_cfg_pkg::CntRefitRejected];
  release dut.u_counters.count_q[otf_cfg_pkg::CntVertices];
  s = '0;
  s.bad_hit = '1;
  s.refit = 1'b1;
  s.refit_reject = 1'b1;
  s.event_vertex = 1'b1;
  repeat (4) pulse_stat(s);
  repeat (2) @(posedge clk);
  check_reg(16'h0130, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
  check_reg(AddrRefits, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
  check_reg(AddrRefitRejected, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
  check_reg(AddrVertices, 32'hFFFF_FFFF, 32'hFFFF_FFFF);

  // Clear
  write_reg(AddrCtrl, 32'h4, 1'b0);
  foreach (exp_count[addr]) check_reg(16'(addr), 32'h0, 32'hFFFF_FFFF);
  $display("counters: %0d counters count their pulses, four saturate, CLEAR_COUNTERS clears them all",
           count_regs);
endtask

// Every register except the ones that survive presetn holds its reset value
task automatic check_apb_defaults(input string phase);
  logic [31:0] data;
  for (int r = 0; r < reg_count; r++) begin
    logic [15:0] addr = 16'(reg_addr[r]);
    if (reg_access[r] == 2 || addr == AddrStatus || addr == AddrBuild) continue;
    if (addr >= AddrBlockLayer && addr < AddrBlockLayer + 16'h40) continue;
    check_reg(addr, reg_reset[r], ~reg_dynamic[r]);
  end
  $display("%s: registers, shadows and counters are back at their reset values", phase);
endtask

// presetn alone keeps banks, the active pointer and BLOCK_LAYER
task automatic check_presetn_alone();
  logic [31:0] data;
  write_reg(AddrCtrl, 32'h1, 1'b0);
  event_in(1'b1);
  write_reg(AddrCtrl, 32'h3, 1'b0);
  check_reg(AddrStatus, 32'h3, 32'h7);
  write_reg(AddrGeoAddr, 32'h123, 1'b0);
  begin
    stat_t s = '0;
    s.refit = 1'b1;
    s.refit_reject = 1'b1;
    s.sb_removed = 1'b1;
    s.sb_rx_lost = 2'b11;
    pulse_stat(s);
  end
  repeat (2) @(posedge clk);
  check_reg(AddrRefits, 32'h1, 32'hFFFF_FFFF);
  check_reg(AddrRefitRejected, 32'h1, 32'hFFFF_FFFF);
  check_reg(AddrSbRemoved, 32'h1, 32'hFFFF_FFFF);
  check_reg(AddrSbRxLost, 32'h2, 32'hFFFF_FFFF);
  pulse_resets(1'b1, 1'b0, 3);

  // First access in the first cycle after the reset ends
  @(posedge apb_rst_done);
  read_reg(AddrId, data, 1'b0);
  if (data !== reset_value(AddrId)) fail("first access after presetn read the wrong ID");
  check_apb_defaults("presetn alone");
  check_reg(AddrBlockLayer + 16'h4, 32'h3, 32'hFFFF_FFFF);
  if (cfg_if.active_bank !== 1'b0 || cfg_if.bank[0].qopt_cut !== 16'h3333) fail("presetn changed a bank");
  if (cfg_if.enable !== 1'b0) fail("presetn left the data path enabled");

  // The cancelled commit never happens
  event_out(1'b1, 1'b0);
  repeat (8) @(posedge clk);
  if (cfg_if.active_bank !== 1'b0) fail("cancelled commit switched the bank");
  $display("presetn alone: banks, active pointer and BLOCK_LAYER kept, pending commit cancelled");
endtask

// rst_n alone keeps every register and finishes a pending commit
task automatic check_rst_n_alone();
  logic [31:0] data;
  logic [31:0] rdata;
  bit err;
  int waits;
  write_reg(AddrQoptCut, 32'h4444, 1'b0);
  begin
    stat_t s = '0;
    s.hit_cap = 1'b1;
    s.refit = 1'b1;
    s.refit_reject = 1'b1;
    pulse_stat(s);
  end
  event_in(1'b1);
  event_in(1'b1);
  write_reg(AddrCtrl, 32'h2, 1'b0);
  check_reg(AddrStatus, 32'h2, 32'h7);
  #1 rst_n_pin = 1'b0;
  repeat (6) @(posedge clk);
  check_reg(AddrStatus, 32'h14, 32'h1F);
  write_reg(AddrGeoCmd, 32'h1, 1'b1);
  write_reg(AddrBlockLayer, 32'h1, 1'b1);
  check_reg(AddrQoptCut, 32'h4444, 32'hFFFF_FFFF);
  check_reg(16'h0110, 32'h1, 32'hFFFF_FFFF);
  check_reg(AddrRefits, 32'h1, 32'hFFFF_FFFF);
  check_reg(AddrRefitRejected, 32'h1, 32'hFFFF_FFFF);
  if (cfg_if.active_bank !== 1'b1 || cfg_if.bank[1].qopt_cut !== 16'h4444) begin
    fail("pending commit did not complete during the data path reset");
  end
  #1 rst_n_pin = 1'b1;

  // Table command set up in the first cycle with the data path out of reset
  @(posedge dp_rst_done);
  write_reg(AddrGeoCmd, 32'h2, 1'b0);
  check_reg(AddrStatus, 32'h0C, 32'h1F);

  // A table read cut short by the data path reset
  fork
    apb(1'b1, AddrGeoCmd, 32'h2, 4'hF, rdata, err, waits);
    begin
      @(posedge clk);
      #1 rst_n_pin = 1'b0;
      repeat (4) @(posedge clk);
      #1 rst_n_pin = 1'b1;
    end
  join
  if (!err) fail("table read during a data path reset completed without PSLVERR");
  while (!dp_rst_done) @(posedge clk);
  $display("rst_n alone: registers kept, STATUS shows the reset, table access refused, pending commit done");
endtask

// Writes below, at and above both ends of every accepted range, read back
task automatic check_ranges();
  int ranged = 0;
  int clamped = 0;
  for (int r = 0; r < reg_count; r++) begin
    logic [15:0] addr = 16'(reg_addr[r]);
    logic [31:0] values[$];
    if (!reg_ranged[r]) continue;
    values = '{32'h0, reg_low[r], reg_low[r] + 1, reg_high[r] - 1, reg_high[r], reg_high[r] + 1, reg_rw[r],
               32'hFFFF_FFFF};
    if (reg_low[r] != 0) values.push_back(reg_low[r] - 1);
    foreach (values[v]) begin
      write_reg(addr, values[v], 1'b0);
      check_reg(addr, stored_value(r, values[v]), 32'hFFFF_FFFF);
    end
    write_reg(addr, reg_reset[r], 1'b0);
    ranged++;
    if (reg_low[r] != 0 || reg_high[r] != reg_rw[r]) clamped++;
  end
  if (clamped == 0) fail("the register document gives no clamped range");

  // Clamped range ends as literal values
  write_reg(AddrRefRadius, 32'h0, 1'b0);
  check_reg(AddrRefRadius, 32'd8000, 32'hFFFF_FFFF);
  write_reg(AddrRefRadius, 32'hFFFF, 1'b0);
  check_reg(AddrRefRadius, 32'd34560, 32'hFFFF_FFFF);
  write_reg(AddrHitVarRphi0 + 16'h14, 32'd4, 1'b0);
  check_reg(AddrHitVarRphi0 + 16'h14, 32'd5, 32'hFFFF_FFFF);
  write_reg(AddrHitVarZ0 + 16'h14, 32'd0, 1'b0);
  check_reg(AddrHitVarZ0 + 16'h14, 32'd1, 32'hFFFF_FFFF);

  // Byte writes whose merged value leaves the range
  begin
    logic [15:0] addrs[3] = '{AddrRefRadius, AddrHitVarRphi0 + 16'hC, AddrHitVarZ0 + 16'h8};
    logic [31:0] starts[3] = '{32'h0000_5140, 32'h0000_0100, 32'h0000_0100};
    logic [31:0] rdata;
    bit err;
    int waits;
    foreach (addrs[k]) begin
      int r = reg_index[int'(addrs[k])];
      logic [31:0] value;
      write_reg(addrs[k], starts[k], 1'b0);
      apb(1'b1, addrs[k], 32'h0, 4'b0010, rdata, err, waits);
      if (err) fail("strobed write to a clamped register failed");
      check_reg(addrs[k], reg_low[r], 32'hFFFF_FFFF);
      value = reg_low[r];
      for (int strb = 0; strb < 16; strb++) begin
        logic [31:0] data = $urandom;
        apb(1'b1, addrs[k], data, 4'(strb), rdata, err, waits);
        if (err) fail("strobed write to a clamped register failed");
        for (int b = 0; b < 4; b++) if (strb[b]) value[b*8+:8] = data[b*8+:8];
        value = stored_value(r, value);
        check_reg(addrs[k], value, 32'hFFFF_FFFF);
      end
      write_reg(addrs[k], reg_reset[r], 1'b0);
    end
  end

  // A commit copies the clamped values into the bank
  write_reg(AddrRefRadius, 32'hFFFF_FFFF, 1'b0);
  for (int l = 0; l < NumLayers; l++) begin
    write_reg(AddrHitVarRphi0 + 16'(4 * l), 32'h0, 1'b0);
    write_reg(AddrHitVarZ0 + 16'(4 * l), 32'h0, 1'b0);
  end
  commit_and_wait();
  if (cfg_if.bank[cfg_if.active_bank].ref_radius !== 16'd34560) fail("bank REF_RADIUS not clamped");
  for (int l = 0; l < NumLayers; l++) begin
    if (cfg_if.bank[cfg_if.active_bank].hit_var_rphi[l] !== 16'd5 ||
        cfg_if.bank[cfg_if.active_bank].hit_var_z[l] !== 16'd1) begin
      fail($sformatf("bank hit variances of layer %0d not clamped", l));
    end
  end
  write_reg(AddrRefRadius, reset_value(AddrRefRadius), 1'b0);
  for (int l = 0; l < NumLayers; l++) begin
    write_reg(AddrHitVarRphi0 + 16'(4 * l), reset_value(AddrHitVarRphi0 + 16'(4 * l)), 1'b0);
    write_reg(AddrHitVarZ0 + 16'(4 * l), reset_value(AddrHitVarZ0 + 16'(4 * l)), 1'b0);
  end
  commit_and_wait();
  $display("ranges: %0d registers written below, at and above their range ends, %0d of them clamped", ranged,
           clamped);
  $display("ranges: strobed writes clamped after the merge, a commit copies the clamped values");
endtask

// Commit and wait for the switch
task automatic commit_and_wait();
  bit start_bank = cfg_if.active_bank;
  int waits = 0;
  write_reg(AddrCtrl, 32'h2, 1'b0);
  while (cfg_if.active_bank === start_bank) begin
    @(posedge clk);
    #1;
    if (++waits > 20) fail("commit never switched the bank");
  end
endtask

initial begin
  logic [31:0] data;
  logic [31:0] rdata;
  bit err;
  int waits;
  cfg_if.stat = '0;
  cfg_if.dp_idle = 1'b1;
  cfg_if.late_valid = 1'b0;
  cfg_if.late_links = '0;
  geo_cmds = 0;
  load_map();

  // Power-on with a read held through the reset
  #1;
  psel = 1'b1;
  penable = 1'b0;
  paddr = AddrId;
  pwrite = 1'b0;
  repeat (3) @(posedge clk);
  #1 penable = 1'b1;
  repeat (4) @(posedge clk);
  #1;
  presetn_pin = 1'b1;
  rst_n_pin = 1'b1;
  waits = 0;
  do begin
    @(posedge clk);
    if (pready && !apb_rst_done) fail("transfer completed during reset");
    waits++;
  end while (!pready);
  if (prdata !== reset_value(AddrId) || pslverr) fail("held read returned the wrong ID");
  $display("power-on: read held through the reset completed after %0d cycles", waits);
  #1;
  psel = 1'b0;
  penable = 1'b0;

  check_reset_values("power-on");
  check_pv_power_on("power-on");
  check_sb_power_on("power-on");
  check_address_space();
  check_access_types();
  check_strobes();
  check_geometry();
  check_commit();
  check_counters();
  check_presetn_alone();
  check_rst_n_alone();
  check_ranges();
  check_pv_ranges();
  check_pv_banks();
  check_two_endings();
  check_sb_strobes();
  check_sb_timeout_clamp();
  check_sb_banks();
  check_sb_counters();
  check_short_dp_idle();
  check_short_dp_commit();
  check_short_presetn_abandon();
  check_short_power_on();

  // Power-on again restores banks and BLOCK_LAYER
  pulse_resets(1'b1, 1'b1, 4);
  while (!apb_rst_done) @(posedge clk);
  check_reset_values("power-on again");
  check_pv_power_on("power-on again");
  check_sb_power_on("power-on again");
  if (cfg_if.active_bank !== 1'b0 || cfg_if.bank[0] !== cfg_if.bank[1]) fail("banks not restored");
  if (cfg_if.bank[0].qopt_cut !== 16'(reset_value(AddrQoptCut))) fail("bank not at its reset value");

  otf_tb_verdict_pkg::pass();
end
