// One-cycle resets

// Cycles of the Hough clear after the data path leaves reset
localparam int unsigned ClearCycles = 66;

// Pulse rst_n for width edges, the first at the next edge
task automatic pulse_dp_reset(input int width);
  #1 rst_n_pin = 1'b0;
  repeat (width) @(posedge clk);
  #1 rst_n_pin = 1'b1;
endtask

// Stand in for the data path idle flags, which fall at the leaf reset edge and rise after the clear
task automatic model_dp_clear();
  do @(posedge clk); while (dp_rst_n !== 1'b0);
  #1 cfg_if.dp_idle = 1'b0;
  do @(posedge clk); while (dp_rst_n !== 1'b1);
  repeat (ClearCycles) @(posedge clk);
  #1 cfg_if.dp_idle = 1'b1;
endtask

// STATUS.DP_IDLE reads 0 in every read that can see an rst_n pulse of one or two cycles
task automatic check_short_dp_idle();
  logic [31:0] data;
  for (int width = 1; width <= 2; width++) begin
    for (int offset = 0; offset <= width + 3; offset++) begin
      @(posedge clk);
      fork
        pulse_dp_reset(width);
        model_dp_clear();
        begin
          repeat (offset) @(posedge clk);
          read_reg(AddrStatus, data, 1'b0);
          if (data[3] !== 1'b0) begin
            fail($sformatf("STATUS = %h with DP_IDLE set, setup %0d edges after the first of %0d low edges",
                           data, offset, width));
          end
        end
      join
    end
  end
  check_reg(AddrStatus, 32'h08, 32'h18);
  $display("short rst_n: DP_IDLE reads 0 from the first read after a pulse of one or two cycles");
endtask

// A commit held by the inactive bank completes before STATUS shows the data path out of reset
task automatic check_short_dp_commit();
  logic [31:0] data;
  int seen = 0;
  for (int offset = 0; offset <= 6; offset++) begin
    bit target = !cfg_if.active_bank;
    event_in(target);
    write_reg(AddrCtrl, 32'h2, 1'b0);
    repeat (8) @(posedge clk);
    check_reg(AddrStatus, 32'h2, 32'h12);
    fork
      pulse_dp_reset(1);
      begin
        repeat (offset) @(posedge clk);
        read_reg(AddrStatus, data, 1'b0);
      end
    join
    if (!data[4]) begin
      seen++;
      if (data[1] !== 1'b0 || data[2] !== target) begin
        fail($sformatf("STATUS = %h out of reset with the commit into bank %0d not done, setup %0d edges after the low edge",
                       data, target, offset));
      end
    end
    while (!dp_rst_done) @(posedge clk);
    check_reg(AddrStatus, 32'(target) << 2, 32'h16);
  end
  if (seen == 0) fail("no read after the one-cycle rst_n saw the data path out of reset");
  $display("short rst_n: a held commit is done in every read that shows the data path out of reset (%0d reads)",
           seen);
endtask

// A master drops its transfer at the edge that samples a one-cycle presetn low
task automatic check_short_presetn_abandon();
  logic [31:0] data;
  #1;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = AddrId;
  @(posedge clk);
  #1;
  penable = 1'b1;
  presetn_pin = 1'b0;
  @(posedge clk);
  #1;
  psel = 1'b0;
  penable = 1'b0;
  presetn_pin = 1'b1;
  while (!apb_rst_done) @(posedge clk);
  read_reg(AddrId, data, 1'b0);
  if (data !== reset_value(AddrId)) fail("ID read after an abandoned transfer is wrong");
  $display("short presetn: a transfer abandoned at the reset edge leaves the port working");
endtask

// One-cycle power-on reset with bank 1 active
task automatic check_short_power_on();
  if (cfg_if.active_bank !== 1'b1) commit_and_wait();
  write_reg(AddrQoptCut, 32'h1234, 1'b0);
  pulse_resets(1'b1, 1'b1, 1);
  while (!apb_rst_done || !dp_rst_done) @(posedge clk);
  repeat (4) @(posedge clk);
  if (cfg_if.active_bank !== 1'b0 || cfg_if.bank[0] !== cfg_if.bank[1]) fail("one-cycle power-on left the banks apart");
  if (cfg_if.bank[0].qopt_cut !== 16'(reset_value(AddrQoptCut))) fail("one-cycle power-on left a bank changed");
  check_reset_values("one-cycle power-on");
  commit_and_wait();
  if (cfg_if.bank[1] !== cfg_if.bank[0]) fail("commit after a one-cycle power-on copied other values");
  $display("short power-on: bank 0 active with reset values, no check fired");
endtask
