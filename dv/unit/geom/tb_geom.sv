// Geometry unit testbench

module tb_geom;
  import otf_pkg::*;
  import otf_tb_verdict_pkg::*;

  localparam int Latency = otf_geom_pkg::GeomLatency;
  localparam int Slots = 64;
  localparam int ReadLatency = 2;
  localparam int MaxMismatches = 20;

  typedef struct {
    bit valid;
    logic [RadiusW-1:0] r;
    logic [PhiW-1:0] phi;
    logic [ZW-1:0] z;
    logic [HtPhiW-1:0] phit;
    logic [HtStepW-1:0] step;
    logic [ColW-1:0] col_lo;
    logic [ColW-1:0] col_hi;
    logic win_valid;
    logic [HitIdxW-1:0] idx;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n;
  logic idle;

  otf_cfg_if cfg ();
  otf_geotab_if geotab ();
  otf_lane_if lane ();
  otf_geom_if geo ();

  otf_geom dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .geotab(geotab),
      .lane  (lane),
      .geo   (geo),
      .idle  (idle)
  );

  always #1 clk = ~clk;

  // Expected outputs by cycle
  expect_t expect_hit[Slots][NumLayers];
  bit expect_eoe[Slots];
  bit expect_hbuf[Slots];
  bit expect_read[Slots];
  logic [GeomEntryW-1:0] expect_rdata[Slots];

  expect_t staged[NumLayers];
  int cycle = 0;
  bit checking = 1'b0;
  ErrorLog errors = new();
  int hits_checked = 0;
  int reads_checked = 0;
  int tokens_checked = 0;

  // Clear every expectation, as a reset empties the pipeline
  task automatic clear_slots();
    for (int s = 0; s < Slots; s++) begin
      for (int l = 0; l < NumLayers; l++) expect_hit[s][l].valid = 1'b0;
      expect_eoe[s]  = 1'b0;
      expect_read[s] = 1'b0;
    end
  endtask

  function automatic bit slot_busy(int slot);
    bit busy = expect_eoe[slot%Slots];
    for (int l = 0; l < NumLayers; l++) busy |= expect_hit[slot%Slots][l].valid;
    return busy;
  endfunction

  // Stop after twenty mismatches
  function automatic void mismatch(input string what);
    errors.error_at(cycle, what);
    if (errors.count >= MaxMismatches) fail($sformatf("%0d mismatches", errors.count));
  endfunction

  // Compare the outputs of this cycle with the model
  task automatic check_outputs();
    int slot = cycle % Slots;
    bit idle_expect = 1'b1;
    for (int c = 0; c < Latency; c++) idle_expect &= !slot_busy(cycle + c);
    if (idle !== idle_expect) mismatch($sformatf("idle %b, expected %b", idle, idle_expect));

    for (int l = 0; l < NumLayers; l++) begin
      expect_t e = expect_hit[slot][l];
      if (geo.valid[l] !== e.valid) begin
        mismatch($sformatf("lane %0d valid %b, expected %b", l, geo.valid[l], e.valid));
      end else if (e.valid) begin
        hits_checked++;
        if (geo.pos[l].r !== e.r || geo.pos[l].phi !== e.phi || geo.pos[l].z !== e.z)
          mismatch($sformatf(
               "lane %0d idx %0d pos r %h phi %h z %h, expected %h %h %h",
               l,
               e.idx,
               geo.pos[l].r,
               geo.pos[l].phi,
               geo.pos[l].z,
               e.r,
               e.phi,
               e.z
               ));
        if (geo.ht[l].phit !== e.phit || geo.ht[l].step !== e.step)
          mismatch($sformatf(
               "lane %0d idx %0d phit %h step %h, expected %h %h",
               l,
               e.idx,
               geo.ht[l].phit,
               geo.ht[l].step,
               e.phit,
               e.step
               ));
        if (geo.ht[l].col_lo !== e.col_lo || geo.ht[l].col_hi !== e.col_hi
            || geo.ht[l].win_valid !== e.win_valid)
          mismatch($sformatf(
               "lane %0d idx %0d window %0d..%0d %b, expected %0d..%0d %b",
               l,
               e.idx,
               geo.ht[l].col_lo,
               geo.ht[l].col_hi,
               geo.ht[l].win_valid,
               e.col_lo,
               e.col_hi,
               e.win_valid
               ));
        if (geo.idx[l] !== e.idx || geo.ht[l].idx !== e.idx)
          mismatch($sformatf("lane %0d idx %0d/%0d, expected %0d", l, geo.idx[l], geo.ht[l].idx, e.idx));
      end
    end

    if (geo.eoe !== expect_eoe[slot]) begin
      mismatch($sformatf("eoe %b, expected %b", geo.eoe, expect_eoe[slot]));
    end else if (expect_eoe[slot]) begin
      tokens_checked++;
      if (geo.hbuf !== expect_hbuf[slot])
        mismatch($sformatf("token hbuf %b, expected %b", geo.hbuf, expect_hbuf[slot]));
    end

    if (geotab.rvalid !== expect_read[slot]) begin
      mismatch($sformatf("table rvalid %b, expected %b", geotab.rvalid, expect_read[slot]));
    end else if (expect_read[slot]) begin
      reads_checked++;
      if (geotab.rdata !== expect_rdata[slot])
        mismatch($sformatf("table read %h, expected %h", geotab.rdata, expect_rdata[slot]));
    end

    for (int l = 0; l < NumLayers; l++) expect_hit[slot][l].valid = 1'b0;
    expect_eoe[slot]  = 1'b0;
    expect_read[slot] = 1'b0;
  endtask

  // Drive nothing for one cycle
  task automatic drive_quiet();
    lane.valid = '0;
    lane.eoe   = 1'b0;
    geotab.req = 1'b0;
    geotab.we  = 1'b0;
  endtask

  // Run one cycle: check at the falling edge, then drive the next inputs
  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    if (checking) check_outputs();
    drive_quiet();
  endtask

  initial begin
    int fd;
    string line;
    string op;
    static int lines = 0;
    int count;

    drive_quiet();
    lane.hit = '0;
    lane.bank = 1'b0;
    lane.hbuf = 1'b0;
    geotab.addr = '0;
    geotab.wdata = '0;
    cfg.enable = 1'b0;
    cfg.active_bank = 1'b0;
    cfg.bank[0] = '0;
    cfg.bank[1] = '0;
    cfg.blk_layer = '1;
    clear_slots();

    fd = open_vectors("geom.vec");

    // Start from reset
    rst_n = 1'b0;
    repeat (4) next_cycle();
    rst_n = 1'b1;
    checking = 1'b1;
    $display("tb_geom: reset done, running vectors");

    while ($fgets(
        line, fd
    )) begin
      lines++;
      op = line.substr(0, 0);
      case (op)
        "B": begin
          int owner[GeomBlocks];
          count = $sscanf(
              line,
              "B %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              owner[0],
              owner[1],
              owner[2],
              owner[3],
              owner[4],
              owner[5],
              owner[6],
              owner[7],
              owner[8],
              owner[9],
              owner[10],
              owner[11],
              owner[12],
              owner[13],
              owner[14],
              owner[15]
          );
          for (int b = 0; b < GeomBlocks; b++) cfg.blk_layer[b] = LayerW'(owner[b]);
        end
        "C": begin
          int bank;
          logic [31:0] value[5];
          count = $sscanf(line, "C %d %h %h %h %h %h", bank, value[0], value[1], value[2], value[3],
                          value[4]);
          cfg.bank[bank].sector_phi = PhiW'(value[0]);
          cfg.bank[bank].ref_radius = RadiusW'(value[1]);
          cfg.bank[bank].phi_row_scale = 16'(value[2]);
          cfg.bank[bank].col_step_scale = 16'(value[3]);
          cfg.bank[bank].bend_tol = 3'(value[4]);
        end
        "W", "R": begin
          logic [31:0] addr;
          logic [GeomEntryW-1:0] data;
          count = $sscanf(line.substr(2, line.len() - 1), "%h %h", addr, data);
          geotab.req = 1'b1;
          geotab.we = (op == "W");
          geotab.addr = ModuleW'(addr);
          geotab.wdata = (op == "W") ? data : ~data;
          if (op == "R") begin
            expect_read[(cycle+ReadLatency)%Slots]  = 1'b1;
            expect_rdata[(cycle+ReadLatency)%Slots] = data;
          end
          next_cycle();
        end
        "I": begin
          int cycles;
          count = $sscanf(line, "I %d", cycles);
          repeat (cycles) next_cycle();
        end
        "X": begin
          int cycles;
          count = $sscanf(line, "X %d", cycles);
          rst_n = 1'b0;
          clear_slots();
          repeat (cycles) next_cycle();
          rst_n = 1'b1;
          $display("tb_geom: reset released at cycle %0d", cycle);
        end
        "L": begin
          int l;
          logic [31:0] value[5];
          count = $sscanf(line, "L %d %h %h %h %h %h", l, value[0], value[1], value[2], value[3],
                          value[4]);
          lane.hit[l].module_id = ModuleW'(value[0]);
          lane.hit[l].u = LocalUW'(value[1]);
          lane.hit[l].v = LocalVW'(value[2]);
          lane.hit[l].bend = BendW'(value[3]);
          lane.hit[l].idx = HitIdxW'(value[4]);
          staged[l].idx = HitIdxW'(value[4]);
        end
        "E": begin
          int l;
          logic [31:0] value[8];
          count = $sscanf(
              line,
              "E %d %h %h %h %h %h %h %h %h",
              l,
              value[0],
              value[1],
              value[2],
              value[3],
              value[4],
              value[5],
              value[6],
              value[7]
          );
          staged[l].valid = 1'b1;
          staged[l].r = RadiusW'(value[0]);
          staged[l].phi = PhiW'(value[1]);
          staged[l].z = ZW'(value[2]);
          staged[l].phit = HtPhiW'(value[3]);
          staged[l].step = HtStepW'(value[4]);
          staged[l].col_lo = ColW'(value[5]);
          staged[l].col_hi = ColW'(value[6]);
          staged[l].win_valid = value[7][0];
        end
        "H": begin
          int valid;
          int bank;
          int hbuf;
          int eoe;
          int slot;
          count = $sscanf(line, "H %h %d %d %d", valid, bank, hbuf, eoe);
          slot = (cycle + Latency) % Slots;
          lane.valid = NumLayers'(valid);
          lane.bank = bank[0];
          lane.hbuf = hbuf[0];
          lane.eoe = eoe[0];
          for (int l = 0; l < NumLayers; l++) begin
            expect_hit[slot][l] = staged[l];
            expect_hit[slot][l].valid = valid[l];
            staged[l].valid = 1'b0;
          end
          expect_eoe[slot]  = eoe[0];
          expect_hbuf[slot] = hbuf[0];
          next_cycle();
        end
        default: ;
      endcase
      if (lines % 2000 == 0)
        $display("tb_geom: %0d lines, cycle %0d, %0d hits checked", lines, cycle, hits_checked);
    end
    $fclose(fd);

    // Drain the pipeline
    repeat (Latency + 4) next_cycle();

    $display("tb_geom: %0d hits, %0d end-of-event tokens and %0d table reads checked",
             hits_checked, tokens_checked, reads_checked);
    if (errors.count != 0) fail($sformatf("%0d mismatches", errors.count));
    if (hits_checked == 0 || reads_checked == 0 || tokens_checked == 0) fail("nothing was checked");
    pass();
  end

endmodule
