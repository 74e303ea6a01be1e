// Kalman worker unit testbench

module tb_kfupd;
  import otf_pkg::*;
  import otf_kf_pkg::*;
  import otf_tb_verdict_pkg::*;

  localparam int unsigned MaxReqs = 16384;
  localparam int unsigned MaxPhases = 64;
  localparam int unsigned NumBuilds = 2;
  localparam int unsigned BurstReqs = 20;
  localparam int unsigned MaxReport = 20;
  localparam int unsigned ExportFieldW = 16 + 18 + 16 + 16 + 16 + 14 + 14 + 1 + ColW + RowW + 1 + PhiW;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  bank_cfg_t banks[2];
  logic banks_loaded = 1'b0;
  string dir;
  logic start_updates = 1'b0;
  logic start_burst = 1'b0;
  logic start_tables = 1'b0;

  // Print the fields of a result that differ from the model
  task automatic show_mismatch(input kf_res_t got, input kf_res_t expected);
    logic signed [KfCovW-1:0] got_par;
    logic signed [KfCovW-1:0] exp_par;
    logic signed [KfCovW-1:0] got_cov;
    logic signed [KfCovW-1:0] exp_cov;
    for (int p = 0; p < KfParMax; p++) begin
      got_par = got.state.par[p];
      exp_par = expected.state.par[p];
      if (got_par !== exp_par) $display("  par[%0d] got %0d expected %0d", p, got_par, exp_par);
    end
    for (int c = 0; c < KfCovMax; c++) begin
      got_cov = got.state.cov[c];
      exp_cov = expected.state.cov[c];
      if (got_cov !== exp_cov) $display("  cov[%0d] got %0d expected %0d", c, got_cov, exp_cov);
    end
    $display("  chi2 got %0d %0d expected %0d %0d, dchi2 got %0d %0d expected %0d %0d",
             got.state.chi2_rphi, got.state.chi2_rz, expected.state.chi2_rphi,
             expected.state.chi2_rz, got.dchi2_rphi, got.dchi2_rz, expected.dchi2_rphi,
             expected.dchi2_rz);
    $display("  sat got %0d expected %0d", got.state.sat, expected.state.sat);
    $display("  minor got %0h %0h expected %0h %0h", got.state.minor_exp, got.state.minor_mant,
             expected.state.minor_exp, expected.state.minor_mant);
  endtask

  // One worker, seed and export per build, each with its own vectors
  for (genvar b = 0; b < NumBuilds; b++) begin : g_build
    localparam logic FitD0 = (b != 0);
    localparam string Suffix = (b != 0) ? "_d0" : "";
    localparam string Name = (b != 0) ? "FIT_D0=1" : "FIT_D0=0";

    otf_kf_if kf ();

    // Each build has its own banks, so that its bank 1 can change between phases of its requests
    otf_cfg_if cfg ();

    initial begin
      wait (banks_loaded);
      cfg.bank[0] = banks[0];
      cfg.bank[1] = banks[1];
      cfg.enable = 1'b1;
      cfg.active_bank = 1'b0;
      cfg.blk_layer = '0;
    end

    otf_kfupd #(
        .FIT_D0(FitD0)
    ) dut (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (cfg),
        .kf   (kf)
    );

    int unsigned gaps[MaxReqs];
    kf_req_t reqs[MaxReqs];
    kf_res_t exp_res[MaxReqs];
    int unsigned phase_at[MaxPhases];
    bank_cfg_t phase_bank[MaxPhases];
    int unsigned num_phases;
    int unsigned phase;
    int unsigned num_reqs;
    int unsigned num_res;
    int unsigned results_seen = 0;
    ErrorLog errors = new({"kfupd ", Name}, MaxReport);
    logic updates_done = 1'b0;
    logic burst_done = 1'b0;
    logic tables_done = 1'b0;

    task automatic load_vectors();
      int fd;
      int unsigned gap;
      kf_req_t req;
      kf_res_t res;
      fd = open_vectors({dir, "/req", Suffix, ".vec"});
      num_reqs = 0;
      while ($fscanf(
          fd, "%d %h\n", gap, req
      ) == 2) begin
        if (num_reqs >= MaxReqs) fail("too many requests");
        gaps[num_reqs] = gap;
        reqs[num_reqs] = req;
        num_reqs++;
      end
      $fclose(fd);
      fd = open_vectors({dir, "/res", Suffix, ".vec"});
      num_res = 0;
      while ($fscanf(
          fd, "%h\n", res
      ) == 1) begin
        if (num_res >= MaxReqs) fail("too many results");
        exp_res[num_res] = res;
        num_res++;
      end
      $fclose(fd);
      if (num_reqs == 0 || num_reqs != num_res) fail("request and result counts differ");

      // Bank 1 of the requests from each listed index on
      num_phases = 0;
      fd = $fopen({dir, "/phase", Suffix, ".vec"}, "r");
      if (fd != 0) begin
        int unsigned at;
        bank_cfg_t bank;
        while ($fscanf(
            fd, "%d %h\n", at, bank
        ) == 2) begin
          if (num_phases >= MaxPhases) fail("too many phases");
          phase_at[num_phases] = at;
          phase_bank[num_phases] = bank;
          num_phases++;
        end
        $fclose(fd);
      end
      $display("kfupd %s: %0d requests loaded", Name, num_reqs);
    endtask

    // Compare each result with the model
    always @(posedge clk) begin
      if (rst_n && kf.res_valid) begin
        if (results_seen >= num_res) begin
          fail({Name, ": more results than requests"});
        end else if (kf.res !== exp_res[results_seen]) begin
          errors.error($sformatf("mismatch at result %0d tag %0h", results_seen, kf.res.tag));
          if (errors.reporting()) show_mismatch(kf.res, exp_res[results_seen]);
        end
        results_seen++;
        if (results_seen % 2000 == 0) $display("kfupd %s: %0d results checked", Name, results_seen);
      end
    end

    // Seed and export against their vectors
    logic seed_in_valid = 1'b0;
    logic [ColW-1:0] seed_col = '0;
    logic [RowW-1:0] seed_row = '0;
    logic seed_bank = 1'b0;
    logic seed_out_valid;
    kf_state_t seed_state;

    otf_kf_seed #(
        .NUM_COLS(NumCols),
        .NUM_ROWS(NumRows),
        .FIT_D0  (FitD0)
    ) u_seed (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (seed_in_valid),
        .col      (seed_col),
        .row      (seed_row),
        .seed_cov (banks[seed_bank].seed_cov),
        .out_valid(seed_out_valid),
        .state    (seed_state)
    );

    logic exp_in_valid = 1'b0;
    kf_state_t exp_state = '0;
    logic exp_bank = 1'b0;
    logic exp_out_valid;
    logic [ExportFieldW-1:0] exp_fields;
    logic signed [15:0] ex_qopt;
    logic signed [17:0] ex_phi0;
    logic signed [15:0] ex_cot;
    logic signed [15:0] ex_z0;
    logic signed [15:0] ex_d0;
    logic [13:0] ex_chi2_rphi;
    logic [13:0] ex_chi2_rz;
    logic ex_sat;
    logic [ColW-1:0] ex_col;
    logic [RowW-1:0] ex_row;
    logic ex_on_grid;
    logic signed [PhiW-1:0] ex_phit;

    otf_kf_export #(
        .NUM_COLS(NumCols),
        .NUM_ROWS(NumRows),
        .FIT_D0  (FitD0)
    ) u_export (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (exp_in_valid),
        .state     (exp_state),
        .ref_radius(banks[exp_bank].ref_radius),
        .out_valid (exp_out_valid),
        .qopt      (ex_qopt),
        .phi0      (ex_phi0),
        .cot_theta (ex_cot),
        .z0        (ex_z0),
        .d0        (ex_d0),
        .chi2_rphi (ex_chi2_rphi),
        .chi2_rz   (ex_chi2_rz),
        .sat       (ex_sat),
        .col       (ex_col),
        .row       (ex_row),
        .on_grid   (ex_on_grid),
        .phit      (ex_phit)
    );

    assign exp_fields = {
      ex_qopt,
      ex_phi0,
      ex_cot,
      ex_z0,
      ex_d0,
      ex_chi2_rphi,
      ex_chi2_rz,
      ex_sat,
      ex_col,
      ex_row,
      ex_on_grid,
      ex_phit
    };

    task automatic run_seeds();
      int fd;
      int unsigned col;
      int unsigned row;
      int unsigned bank;
      int unsigned count;
      kf_state_t expected;
      fd = open_vectors({dir, "/seed", Suffix, ".vec"});
      count = 0;
      while ($fscanf(
          fd, "%h %h %h %h\n", col, row, bank, expected
      ) == 4) begin
        @(negedge clk);
        seed_in_valid = 1'b1;
        seed_col = ColW'(col);
        seed_row = RowW'(row);
        seed_bank = bank[0];
        @(negedge clk);
        seed_in_valid = 1'b0;
        @(negedge clk);
        if (!seed_out_valid) fail({Name, ": seed valid not two cycles after its input"});
        if (seed_state !== expected) begin
          errors.error($sformatf("seed mismatch col %0d row %0d", col, row));
        end
        count++;
      end
      $fclose(fd);
      $display("kfupd %s: %0d seeds checked", Name, count);
    endtask

    task automatic run_exports();
      int fd;
      int unsigned bank;
      int unsigned count;
      kf_state_t state;
      logic [15:0] f_qopt;
      logic [17:0] f_phi0;
      logic [15:0] f_cot;
      logic [15:0] f_z0;
      logic [15:0] f_d0;
      logic [13:0] f_c1;
      logic [13:0] f_c2;
      logic [0:0] f_sat;
      logic [ColW-1:0] f_col;
      logic [RowW-1:0] f_row;
      logic [0:0] f_grid;
      logic [PhiW-1:0] f_phit;
      logic [ExportFieldW-1:0] expected[$];
      fd = open_vectors({dir, "/export", Suffix, ".vec"});
      count = 0;
      fork
        begin
          while ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
              bank,
              state,
              f_qopt,
              f_phi0,
              f_cot,
              f_z0,
              f_d0,
              f_c1,
              f_c2,
              f_sat,
              f_col,
              f_row,
              f_grid,
              f_phit
          ) == 14) begin
            @(negedge clk);
            exp_in_valid = 1'b1;
            exp_state = state;
            exp_bank = bank[0];
            expected.push_back(
                {f_qopt, f_phi0, f_cot, f_z0, f_d0, f_c1, f_c2, f_sat, f_col, f_row, f_grid, f_phit
                });
          end
          @(negedge clk);
          exp_in_valid = 1'b0;
          repeat (KfExportLatency + 2) @(negedge clk);
        end
        begin
          forever begin
            @(posedge clk);
            if (exp_out_valid) begin
              if (expected.size() == 0) fail({Name, ": export result without input"});
              if (exp_fields !== expected[0]) begin
                errors.error($sformatf("export mismatch at %0d: got %h expected %h", count, exp_fields, expected[0]));
              end
              void'(expected.pop_front());
              count++;
            end
          end
        end
      join_any
      disable fork;
      $fclose(fd);
      if (expected.size() != 0) fail({Name, ": export results missing"});
      $display("kfupd %s: %0d exports checked", Name, count);
    endtask

    initial begin
      kf.req_valid = 1'b0;
      kf.req = '0;
      wait (start_updates);
      load_vectors();
      @(negedge clk);

      // Issue the requests back to back, with the gaps of the vectors, and change bank 1 between
      // phases once the updates in flight have finished
      phase = 0;
      for (int unsigned k = 0; k < num_reqs; k++) begin
        while (phase < num_phases && phase_at[phase] == k) begin
          kf.req_valid = 1'b0;
          repeat (KfLatency + 2) @(negedge clk);
          cfg.bank[1] = phase_bank[phase];
          phase++;
        end
        repeat (gaps[k]) begin
          kf.req_valid = 1'b0;
          kf.req = reqs[k];
          @(negedge clk);
        end
        kf.req_valid = 1'b1;
        kf.req = reqs[k];
        @(negedge clk);
        if (k % 2000 == 1999) $display("kfupd %s: %0d requests issued", Name, k + 1);
      end
      kf.req_valid = 1'b0;
      repeat (KfLatency + 4) @(negedge clk);
      if (results_seen != num_res)
        fail($sformatf("%s: %0d of %0d results seen", Name, results_seen, num_res));
      updates_done = 1'b1;

      // Fill the pipeline for the reset
      wait (start_burst);
      for (int unsigned k = 0; k < BurstReqs; k++) begin
        kf.req_valid = 1'b1;
        kf.req = reqs[k];
        @(negedge clk);
      end
      kf.req_valid = 1'b0;
      burst_done   = 1'b1;

      wait (start_tables);
      run_seeds();
      run_exports();
      tables_done = 1'b1;
    end
  end

  initial begin
    int fd;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    fd = open_vectors({dir, "/banks.vec"});
    for (int b = 0; b < 2; b++) begin
      if ($fscanf(fd, "%h\n", banks[b]) != 1) fail("banks.vec short");
    end
    $fclose(fd);
    banks_loaded = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Both builds run their own requests side by side
    start_updates = 1'b1;
    wait (g_build[0].updates_done && g_build[1].updates_done);

    // A reset drops the updates in flight
    start_burst = 1'b1;
    wait (g_build[0].burst_done && g_build[1].burst_done);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (KfLatency + 4) @(negedge clk);
    if (g_build[0].results_seen != g_build[0].num_res || g_build[1].results_seen != g_build[1].num_res)
      fail("results appeared after a reset");
    $display("kfupd: no result after the reset with %0d updates in flight", BurstReqs);

    start_tables = 1'b1;
    wait (g_build[0].tables_done && g_build[1].tables_done);

    if (g_build[0].errors.count + g_build[1].errors.count != 0)
      fail($sformatf("%0d mismatches with FIT_D0=0, %0d with FIT_D0=1", g_build[0].errors.count, g_build[1].errors.count
           ));
    pass($sformatf(
         "%0d and %0d updates of the two builds, seeds and exports bit-exact",
                                       g_build[0].results_seen, g_build[1].results_seen));
  end

  // Watchdog
  initial begin
    #4000000;
    fail("watchdog");
  end

endmodule
