// Configuration unit testbench

module tb_cfg;
  import otf_pkg::*;
  import otf_tb_verdict_pkg::*;

  localparam int unsigned NumCols = 32;
  localparam int unsigned NumWorkers = 6;
  localparam logic [31:0] BuildValue = 32'h0006_2000;
  localparam int unsigned MaxRegs = 512;

  logic clk = 1'b0;
  logic presetn_pin = 1'b0;
  logic rst_n_pin = 1'b0;
  logic apb_rst_n;
  logic apb_rst_done;
  logic dp_rst_n;
  logic dp_rst_done;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  otf_cfg_if cfg_if ();
  otf_geotab_if geo_if ();

  always #5 clk = !clk;

  // Cycle count for timing checks
  int cycle = 0;
  always @(posedge clk) cycle++;

  // Reset trees as at the top
  otf_rst_tree #(
      .NumLeaves(1)
  ) u_apb_rst (
      .clk       (clk),
      .rst_n_in  (presetn_pin),
      .rst_n_leaf(apb_rst_n),
      .done      (apb_rst_done)
  );

  otf_rst_tree #(
      .NumLeaves(1)
  ) u_dp_rst (
      .clk       (clk),
      .rst_n_in  (rst_n_pin),
      .rst_n_leaf(dp_rst_n),
      .done      (dp_rst_done)
  );

  otf_cfg #(
      .FIT_D0        (1'b0),
      .HIT_DROP_REFIT(1'b0),
      .NUM_COLS      (NumCols),
      .NUM_WORKERS   (NumWorkers)
  ) dut (
      .clk         (clk),
      .presetn     (apb_rst_n),
      .rst_n       (dp_rst_n),
      .apb_rst_done(apb_rst_done),
      .dp_rst_done (dp_rst_done),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .pready      (pready),
      .prdata      (prdata),
      .pslverr     (pslverr),
      .cfg         (cfg_if),
      .geotab      (geo_if)
  );

  // Geometry table model: writes land at once, reads answer two cycles later
  logic [GeomEntryW-1:0] geo_mem[int];
  logic [1:0] geo_rd_q;
  logic [ModuleW-1:0] geo_rd_addr_q[2];
  int geo_cmds;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      geo_rd_q <= '0;
    end else begin
      geo_rd_q <= {geo_rd_q[0], geo_if.req && !geo_if.we};
      geo_rd_addr_q[0] <= geo_if.addr;
      geo_rd_addr_q[1] <= geo_rd_addr_q[0];
      if (geo_if.req && geo_if.we) geo_mem[int'(geo_if.addr)] = geo_if.wdata;
    end
    if (geo_if.req) geo_cmds++;
  end

  assign geo_if.rvalid = geo_rd_q[1];
  assign geo_if.rdata = geo_mem.exists(int'(geo_rd_addr_q[1])) ? geo_mem[int'(geo_rd_addr_q[1])] : '0;

  // Register map expected from the documents
  int reg_count;
  int reg_addr[MaxRegs];
  logic [31:0] reg_reset[MaxRegs];
  logic [31:0] reg_rw[MaxRegs];
  logic [31:0] reg_w1[MaxRegs];
  logic [31:0] reg_dynamic[MaxRegs];
  int reg_access[MaxRegs];
  logic [31:0] reg_low[MaxRegs];
  logic [31:0] reg_high[MaxRegs];
  bit reg_ranged[MaxRegs];
  int reg_index[int];

  task automatic load_map();
    int fd;
    string line;
    int addr;
    logic [31:0] reset;
    logic [31:0] rw;
    logic [31:0] w1;
    logic [31:0] dynamic;
    int access;
    logic [31:0] low;
    logic [31:0] high;
    int ranged;
    fd = open_vectors("regs.vec");
    reg_count = 0;
    while ($fgets(line, fd)) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h %h %h %d %h %h %d", addr, reset, rw, w1, dynamic, access, low, high, ranged) != 9)
        fail($sformatf("regs.vec line not understood: %s", line));
      reg_addr[reg_count] = addr;
      reg_reset[reg_count] = reset;
      reg_rw[reg_count] = rw;
      reg_w1[reg_count] = w1;
      reg_dynamic[reg_count] = dynamic;
      reg_access[reg_count] = access;
      reg_low[reg_count] = low;
      reg_high[reg_count] = high;
      reg_ranged[reg_count] = (ranged != 0);
      reg_index[addr] = reg_count;
      reg_count++;
    end
    $fclose(fd);
    $display("map: %0d registers from the register document", reg_count);
  endtask

  // Value a write leaves in a register, clamped to its accepted range
  function automatic logic [31:0] stored_value(input int r, input logic [31:0] value);
    logic [31:0] field = value & reg_rw[r];
    if (field < reg_low[r]) return reg_low[r];
    if (field > reg_high[r]) return reg_high[r];
    return field;
  endfunction

  // One APB transfer, setup phase starting in the current cycle
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'b0;
    @(posedge clk);
    #1 penable = 1'b1;
    waits = 0;
    @(posedge clk);
    while (!pready) begin
      waits++;
      if (waits > 50) fail($sformatf("no pready for address %h", addr));
      @(posedge clk);
    end
    rdata = prdata;
    err = pslverr;
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data, input bit expect_err);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b1, addr, data, 4'hF, rdata, err, waits);
    if (err !== expect_err) fail($sformatf("write %h = %h: pslverr %0b, expected %0b", addr, data, err,
                                           expect_err));
    if (waits != 1 && !(addr == 16'h0394 && data[7:0] == 8'd2 && !err)) begin
      fail($sformatf("write %h took %0d wait states", addr, waits));
    end
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data, input bit expect_err);
    bit err;
    int waits;
    apb(1'b0, addr, '0, 4'h0, data, err, waits);
    if (err !== expect_err) fail($sformatf("read %h: pslverr %0b, expected %0b", addr, err, expect_err));
    if (waits != 1) fail($sformatf("read %h took %0d wait states", addr, waits));
  endtask

  task automatic check_reg(input logic [15:0] addr, input logic [31:0] expected, input logic [31:0] mask);
    logic [31:0] data;
    read_reg(addr, data, 1'b0);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("read %h = %h, expected %h under mask %h", addr, data, expected, mask));
    end
  endtask

  // Reset pins, each held for a few cycles
  task automatic pulse_resets(input bit apb, input bit dp, input int cycles);
    #1;
    if (apb) presetn_pin = 1'b0;
    if (dp) rst_n_pin = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    presetn_pin = 1'b1;
    rst_n_pin = 1'b1;
  endtask

  // Stat pulse driver
  task automatic pulse_stat(input stat_t value);
    #1 cfg_if.stat = value;
    @(posedge clk);
    #1 cfg_if.stat = '0;
  endtask

  task automatic event_in(input bit bank);
    stat_t s = '0;
    s.event_in = 1'b1;
    s.event_in_bank = bank;
    pulse_stat(s);
  endtask

  // The bank of the report that does not pulse is set to the other bank, so a swapped bank field shows
  task automatic event_out(input bit bank, input bit drop);
    stat_t s = '0;
    s.event_out = !drop;
    s.event_drop = drop;
    s.event_out_bank = drop ? !bank : bank;
    s.event_drop_bank = drop ? bank : !bank;
    pulse_stat(s);
  endtask

  // A sent trailer at the port and a drop in egress in the same cycle
  task automatic event_out_and_drop(input bit out_bank, input bit drop_bank, input bit in_valid,
                                    input bit in_bank);
    stat_t s = '0;
    s.event_out = 1'b1;
    s.event_out_bank = out_bank;
    s.event_drop = 1'b1;
    s.event_drop_bank = drop_bank;
    s.event_in = in_valid;
    s.event_in_bank = in_bank;
    pulse_stat(s);
  endtask

  `include "tb_cfg_tests.svh"

endmodule
