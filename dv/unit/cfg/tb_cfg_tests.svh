// Configuration test sequence

localparam logic [15:0] AddrId = 16'h0000;
localparam logic [15:0] AddrCtrl = 16'h0004;
localparam logic [15:0] AddrStatus = 16'h0008;
localparam logic [15:0] AddrBuild = 16'h000C;
localparam logic [15:0] AddrEventsIn = 16'h0100;
localparam logic [15:0] AddrRefits = 16'h0138;
localparam logic [15:0] AddrRefitRejected = 16'h013C;
localparam logic [15:0] AddrVertices = 16'h01B0;
localparam logic [15:0] AddrSbRemoved = 16'h01B4;
localparam logic [15:0] AddrSbMissing = 16'h01B8;
localparam logic [15:0] AddrSbRxBad = 16'h01BC;
localparam logic [15:0] AddrSbRxLost = 16'h01C0;
localparam logic [15:0] AddrCounterEnd = 16'h01C4;
localparam logic [15:0] AddrRefRadius = 16'h020C;
localparam logic [15:0] AddrQoptCut = 16'h0228;
localparam logic [15:0] AddrSeedCov0 = 16'h0240;
localparam logic [15:0] AddrHitVarRphi0 = 16'h0260;
localparam logic [15:0] AddrHitVarZ0 = 16'h0280;
localparam logic [15:0] AddrPvBinShift = 16'h02A0;
localparam logic [15:0] AddrPvWindow = 16'h02A4;
localparam logic [15:0] AddrPvMinSum = 16'h02A8;
localparam logic [15:0] AddrPvWeight0 = 16'h02B0;
localparam logic [15:0] AddrSbCtrl = 16'h02C0;
localparam logic [15:0] AddrSbTimeout = 16'h02C4;
localparam logic [15:0] AddrSbTolQopt = 16'h02C8;
localparam logic [15:0] AddrSbTolPhi0 = 16'h02CC;
localparam logic [15:0] AddrSbTolCot = 16'h02D0;
localparam logic [15:0] AddrSbTolZ0 = 16'h02D4;
localparam logic [15:0] AddrBlockLayer = 16'h0300;
localparam logic [15:0] AddrGeoAddr = 16'h0380;
localparam logic [15:0] AddrGeoData = 16'h0384;
localparam logic [15:0] AddrGeoCmd = 16'h0394;
localparam logic [31:0] StatusDynamic = 32'h0000_0018;

// Expected value of every register after a power-on reset
task automatic check_reset_values(input string phase);
  logic [31:0] data;
  for (int r = 0; r < reg_count; r++) begin
    if (reg_access[r] == 2) begin
      read_reg(16'(reg_addr[r]), data, 1'b1);
    end else begin
      read_reg(16'(reg_addr[r]), data, 1'b0);
      if (reg_addr[r] == int'(AddrBuild)) begin
        if (data !== BuildValue) fail($sformatf("BUILD = %h, expected %h", data, BuildValue));
      end else if ((data & ~reg_dynamic[r]) !== (reg_reset[r] & ~reg_dynamic[r])) begin
        fail($sformatf("%s: reset value of %h is %h, expected %h", phase, reg_addr[r], data, reg_reset[r]));
      end
    end
  end
  $display("%s: %0d reset values match", phase, reg_count);
endtask

// Read every word address and expect PSLVERR exactly where nothing is mapped
task automatic check_address_space();
  logic [31:0] data;
  int errors = 0;
  for (int addr = 0; addr < 16'h0800; addr += 4) begin
    bit mapped = reg_index.exists(addr);
    bit write_only = mapped && reg_access[reg_index[addr]] == 2;
    read_reg(16'(addr), data, !mapped || write_only);
    if (!mapped) errors++;
  end
  read_reg(16'h0800, data, 1'b1);
  read_reg(16'hFFFC, data, 1'b1);
  read_reg(16'h0001, data, 1'b1);
  read_reg(16'h0202, data, 1'b1);
  read_reg(16'h0403, data, 1'b1);
  write_reg(16'h0230, 32'hFFFF_FFFF, 1'b1);
  write_reg(16'h0205, 32'hFFFF_FFFF, 1'b1);
  write_reg(16'h0FF0, 32'hFFFF_FFFF, 1'b1);
  $display("address space: %0d unmapped words and misaligned or high addresses end with PSLVERR", errors);
endtask

// Write and read back every writable register, and try every read-only one
task automatic check_access_types();
  logic [31:0] data;
  logic [31:0] previous;
  for (int r = 0; r < reg_count; r++) begin
    logic [15:0] addr = 16'(reg_addr[r]);
    if (addr == AddrCtrl || addr == AddrGeoCmd) continue;
    if (reg_access[r] == 0) begin
      read_reg(addr, previous, 1'b0);
      write_reg(addr, ~previous, 1'b1);
      if (addr != AddrStatus) check_reg(addr, previous, ~reg_dynamic[r]);
    end else begin
      logic [31:0] pattern = $urandom;
      write_reg(addr, 32'hFFFF_FFFF, 1'b0);
      check_reg(addr, stored_value(r, 32'hFFFF_FFFF), 32'hFFFF_FFFF);
      write_reg(addr, pattern, 1'b0);
      check_reg(addr, stored_value(r, pattern), 32'hFFFF_FFFF);
      write_reg(addr, reg_reset[r], 1'b0);
      check_reg(addr, reg_reset[r], 32'hFFFF_FFFF);
    end
  end
  $display("access types: every writable register reads back its field, clamped to its range, read-only writes fail");
endtask

// Byte strobes on a 27-bit shadow, a 32-bit staging register and the four vertex weight shadows
task automatic check_strobes();
  logic [31:0] rdata;
  bit err;
  int waits;
  for (int k = 0; k < 6; k++) begin
    logic [15:0] addr = (k == 0) ? AddrSeedCov0 : (k == 1) ? AddrGeoData : AddrPvWeight0 + 16'(4 * (k - 2));
    logic [31:0] mask = reg_rw[reg_index[int'(addr)]];
    logic [31:0] value = 32'h0;
    write_reg(addr, 32'h0, 1'b0);
    for (int strb = 0; strb < 16; strb++) begin
      logic [31:0] data = $urandom;
      apb(1'b1, addr, data, 4'(strb), rdata, err, waits);
      if (err) fail("strobed write failed");
      for (int b = 0; b < 4; b++) if (strb[b]) value[b*8+:8] = data[b*8+:8];
      value &= mask;
      check_reg(addr, value, 32'hFFFF_FFFF);
    end
    if (k >= 2) write_reg(addr, reset_value(addr), 1'b0);
  end

  // CTRL and GEO_CMD do nothing without byte 0
  apb(1'b1, AddrCtrl, 32'h7, 4'b1110, rdata, err, waits);
  if (err) fail("CTRL write without byte 0 failed");
  check_reg(AddrCtrl, 32'h0, 32'hFFFF_FFFF);
  check_reg(AddrStatus, 32'h0, 32'h7);
  begin
    int cmds = geo_cmds;
    apb(1'b1, AddrGeoCmd, 32'h1, 4'b1110, rdata, err, waits);
    if (err || geo_cmds != cmds) fail("GEO_CMD without byte 0 acted");
  end
  $display("strobes: every byte pattern on SEED_COV0, GEO_DATA0 and PV_WEIGHT0 to 3, CTRL and GEO_CMD ignore a write without byte 0");
endtask

// Geometry table access and the conditions that refuse it
task automatic check_geometry();
  logic [31:0] data;
  logic [127:0] entry;
  int cmds;
  entry = {$urandom, $urandom, $urandom, $urandom};
  write_reg(AddrGeoAddr, 32'h0ABC, 1'b0);
  for (int j = 0; j < 4; j++) write_reg(AddrGeoData + 16'(4 * j), entry[32*j+:32], 1'b0);
  write_reg(AddrGeoCmd, 32'h1, 1'b0);
  repeat (2) @(posedge clk);
  if (!geo_mem.exists(12'hABC) || geo_mem[12'hABC] !== entry) fail("geometry entry not written");
  for (int j = 0; j < 4; j++) write_reg(AddrGeoData + 16'(4 * j), 32'h0, 1'b0);
  write_reg(AddrGeoCmd, 32'h2, 1'b0);
  for (int j = 0; j < 4; j++) check_reg(AddrGeoData + 16'(4 * j), entry[32*j+:32], 32'hFFFF_FFFF);
  write_reg(AddrGeoCmd, 32'h3, 1'b1);
  write_reg(AddrGeoCmd, 32'h0, 1'b1);

  // Enabled, busy or in reset
  cmds = geo_cmds;
  write_reg(AddrCtrl, 32'h1, 1'b0);
  write_reg(AddrGeoCmd, 32'h1, 1'b1);
  write_reg(AddrBlockLayer, 32'h2, 1'b1);
  write_reg(AddrCtrl, 32'h0, 1'b0);
  #1 cfg_if.dp_idle = 1'b0;
  write_reg(AddrGeoCmd, 32'h2, 1'b1);
  write_reg(AddrBlockLayer + 16'h4, 32'h2, 1'b1);
  #1 cfg_if.dp_idle = 1'b1;
  if (geo_cmds != cmds) fail("refused geometry command reached the table");
  check_reg(AddrBlockLayer, 32'h7, 32'hFFFF_FFFF);
  check_reg(AddrBlockLayer + 16'h4, 32'h7, 32'hFFFF_FFFF);
  write_reg(AddrBlockLayer + 16'h4, 32'h3, 1'b0);
  check_reg(AddrBlockLayer + 16'h4, 32'h3, 32'hFFFF_FFFF);
  if (cfg_if.blk_layer[1] !== 3'd3) fail("blk_layer does not follow BLOCK_LAYER");
  $display("geometry: write and read of an entry, PSLVERR while enabled or busy, bad command values");
endtask

`include "tb_cfg_vertex.svh"
`include "tb_cfg_short_resets.svh"
`include "tb_cfg_tests2.svh"
`include "tb_cfg_sideband.svh"
