// Kalman worker unit testbench

module tb_kfupd;
  import otf_pkg::*;
  import otf_kf_pkg::*;

  localparam int unsigned MaxReqs = 8192;
  localparam int unsigned ExportFieldW = 16 + 18 + 16 + 16 + 16 + 14 + 14 + 1 + ColW + RowW + 1 + PhiW;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  otf_cfg_if cfg ();
  otf_kf_if kf ();
  otf_kf_if kf_d0 ();

  otf_kfupd #(
      .FIT_D0(1'b0)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .kf   (kf)
  );

  // The five-parameter build sees the same requests with an uncorrelated d0
  localparam logic [KfCovW-1:0] D0Var = KfCovW'(1 << 24);

  otf_kfupd #(
      .FIT_D0(1'b1)
  ) dut_d0 (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .kf   (kf_d0)
  );

  function automatic kf_req_t with_d0(kf_req_t req);
    kf_req_t out;
    out = req;
    out.state.par[4] = '0;
    for (int i = 0; i < KfParMax - 1; i++) out.state.cov[kf_tri(i, 4)] = '0;
    out.state.cov[kf_tri(4, 4)] = D0Var;
    return out;
  endfunction

  assign kf_d0.req_valid = kf.req_valid;
  assign kf_d0.req = with_d0(kf.req);

  // Vectors
  bank_cfg_t banks[2];
  int unsigned gaps[MaxReqs];
  kf_req_t reqs[MaxReqs];
  kf_res_t exp_res[MaxReqs];
  int unsigned num_reqs;
  int unsigned num_res;
  int unsigned results_seen;
  int unsigned d0_seen;
  int unsigned errors;
  string dir;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  task automatic load_vectors();
    int fd;
    int code;
    int unsigned gap;
    kf_req_t req;
    kf_res_t res;
    fd = $fopen({dir, "/banks.vec"}, "r");
    if (fd == 0) fail("banks.vec missing");
    for (int b = 0; b < 2; b++) begin
      code = $fscanf(fd, "%h\n", banks[b]);
      if (code != 1) fail("banks.vec short");
    end
    $fclose(fd);
    fd = $fopen({dir, "/req.vec"}, "r");
    if (fd == 0) fail("req.vec missing");
    num_reqs = 0;
    while ($fscanf(
        fd, "%d %h\n", gap, req
    ) == 2) begin
      gaps[num_reqs] = gap;
      reqs[num_reqs] = req;
      num_reqs++;
    end
    $fclose(fd);
    fd = $fopen({dir, "/res.vec"}, "r");
    if (fd == 0) fail("res.vec missing");
    num_res = 0;
    while ($fscanf(
        fd, "%h\n", res
    ) == 1) begin
      exp_res[num_res] = res;
      num_res++;
    end
    $fclose(fd);
    if (num_reqs == 0 || num_reqs != num_res) fail("request and result counts differ");
  endtask

  // Compare each result with the model
  always @(posedge clk) begin
    if (rst_n && kf.res_valid) begin
      if (results_seen >= num_res) begin
        fail("more results than requests");
      end else if (kf.res !== exp_res[results_seen]) begin
        errors++;
        if (errors <= 10) begin
          $display("mismatch at result %0d tag %0h", results_seen, kf.res.tag);
          for (int p = 0; p < KfParMax; p++) begin
            if (kf.res.state.par[p] !== exp_res[results_seen].state.par[p])
              $display(
                  "  par[%0d] got %0d expected %0d",
                  p,
                  $signed(
                      kf.res.state.par[p]
                  ),
                  $signed(
                      exp_res[results_seen].state.par[p]
                  )
              );
          end
          for (int c = 0; c < KfCovMax; c++) begin
            if (kf.res.state.cov[c] !== exp_res[results_seen].state.cov[c])
              $display(
                  "  cov[%0d] got %0d expected %0d",
                  c,
                  $signed(
                      kf.res.state.cov[c]
                  ),
                  $signed(
                      exp_res[results_seen].state.cov[c]
                  )
              );
          end
          $display("  chi2 got %0d %0d expected %0d %0d, dchi2 got %0d %0d expected %0d %0d",
                   kf.res.state.chi2_rphi, kf.res.state.chi2_rz,
                   exp_res[results_seen].state.chi2_rphi, exp_res[results_seen].state.chi2_rz,
                   kf.res.dchi2_rphi, kf.res.dchi2_rz, exp_res[results_seen].dchi2_rphi,
                   exp_res[results_seen].dchi2_rz);
          $display("  sat got %0d expected %0d", kf.res.state.sat, exp_res[results_seen].state.sat);
        end
      end
      results_seen++;
      if (results_seen % 1000 == 0) $display("kfupd: %0d results checked", results_seen);
    end
  end

  // Compare the five-parameter build with the model result and the untouched d0 variance
  always @(posedge clk) begin
    kf_res_t expected;
    if (rst_n && kf_d0.res_valid && d0_seen < num_res) begin
      expected = exp_res[d0_seen];
      expected.state.cov[kf_tri(4, 4)] = D0Var;
      if (kf_d0.res !== expected) begin
        errors++;
        if (errors <= 10)
          $display("five-parameter mismatch at result %0d tag %0h", d0_seen, kf_d0.res.tag);
      end
      d0_seen++;
    end
  end

  // Seed and export against their vectors
  logic seed_in_valid;
  logic [ColW-1:0] seed_col;
  logic [RowW-1:0] seed_row;
  logic seed_bank;
  logic seed_out_valid;
  kf_state_t seed_state;

  otf_kf_seed #(
      .NUM_COLS(NumCols),
      .NUM_ROWS(NumRows),
      .FIT_D0  (1'b0)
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

  logic exp_in_valid;
  kf_state_t exp_state;
  logic exp_bank;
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
      .FIT_D0  (1'b0)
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
    fd = $fopen({dir, "/seed.vec"}, "r");
    if (fd == 0) fail("seed.vec missing");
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
      if (!seed_out_valid) fail("seed valid not two cycles after its input");
      if (seed_state !== expected) begin
        $display("seed mismatch col %0d row %0d", col, row);
        errors++;
      end
      count++;
    end
    $fclose(fd);
    $display("kfupd: %0d seeds checked", count);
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
    fd = $fopen({dir, "/export.vec"}, "r");
    if (fd == 0) fail("export.vec missing");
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
              {f_qopt, f_phi0, f_cot, f_z0, f_d0, f_c1, f_c2, f_sat, f_col, f_row, f_grid, f_phit});
        end
        @(negedge clk);
        exp_in_valid = 1'b0;
        repeat (KfExportLatency + 2) @(negedge clk);
      end
      begin
        forever begin
          @(posedge clk);
          if (exp_out_valid) begin
            if (expected.size() == 0) fail("export result without input");
            if (exp_fields !== expected[0]) begin
              errors++;
              if (errors <= 20)
                $display(
                    "export mismatch at %0d: got %h expected %h", count, exp_fields, expected[0]
                );
            end
            void'(expected.pop_front());
            count++;
          end
        end
      end
    join_any
    disable fork;
    $fclose(fd);
    if (expected.size() != 0) fail("export results missing");
    $display("kfupd: %0d exports checked", count);
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    load_vectors();
    cfg.bank[0] = banks[0];
    cfg.bank[1] = banks[1];
    cfg.enable = 1'b1;
    cfg.active_bank = 1'b0;
    cfg.blk_layer = '0;
    kf.req_valid = 1'b0;
    kf.req = '0;
    seed_in_valid = 1'b0;
    seed_col = '0;
    seed_row = '0;
    seed_bank = 1'b0;
    exp_in_valid = 1'b0;
    exp_state = '0;
    exp_bank = 1'b0;
    results_seen = 0;
    d0_seen = 0;
    errors = 0;
    $display("kfupd: %0d requests loaded", num_reqs);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Requests back to back, with the gaps of the vectors
    for (int unsigned k = 0; k < num_reqs; k++) begin
      repeat (gaps[k]) begin
        kf.req_valid = 1'b0;
        kf.req = reqs[k];
        @(negedge clk);
      end
      kf.req_valid = 1'b1;
      kf.req = reqs[k];
      @(negedge clk);
      if (k % 1000 == 999) $display("kfupd: %0d requests issued", k + 1);
    end
    kf.req_valid = 1'b0;
    repeat (KfLatency + 4) @(negedge clk);
    if (results_seen != num_res) fail($sformatf("%0d of %0d results seen", results_seen, num_res));
    if (d0_seen != num_res) fail("five-parameter results missing");
    $display("kfupd: %0d five-parameter results checked", d0_seen);

    // A reset drops the updates in flight
    for (int unsigned k = 0; k < 20; k++) begin
      kf.req_valid = 1'b1;
      kf.req = reqs[k];
      @(negedge clk);
    end
    kf.req_valid = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (KfLatency + 4) @(negedge clk);
    if (results_seen != num_res || d0_seen != num_res) fail("results appeared after a reset");

    run_seeds();
    run_exports();

    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    $display("TEST PASSED: %0d updates, seeds and exports bit-exact", results_seen);
    $finish;
  end

  // Watchdog
  initial begin
    #4000000;
    fail("watchdog");
  end

endmodule
