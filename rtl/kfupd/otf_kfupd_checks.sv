// Kalman worker checks

// The checks read the covariance, the tag and the flag, so the other fields stay unread
// verilator lint_off UNUSEDSIGNAL
module otf_kfupd_checks
  import otf_pkg::*;
  import otf_kf_pkg::*;
#(
    parameter bit FIT_D0 = 1'b0
) (
    input logic    clk,
    input logic    rst_n,
    input logic    req_valid,
    input kf_req_t req,
    input logic    res_valid,
    input kf_res_t res
);

  localparam int unsigned NP = FIT_D0 ? KfParMax : KfParBase;
  localparam int unsigned ProdW = 2 * KfCovW + 1;

  typedef logic signed [ProdW-1:0] prod_t;

  // Positive variances of a state
  function automatic logic diag_ok(kf_state_t state);
    diag_ok = 1'b1;
    for (int unsigned i = 0; i < NP; i++) begin
      if ($signed(state.cov[kf_tri(i, i)]) <= 0) diag_ok = 1'b0;
    end
  endfunction

  // Nonnegative 2x2 principal minors, exact on the integers because the product of the two variance
  // LSBs equals the square of the covariance LSB
  function automatic logic minors_ok(kf_state_t state);
    prod_t a;
    prod_t b;
    prod_t c;
    minors_ok = 1'b1;
    for (int unsigned i = 0; i < NP; i++) begin
      for (int unsigned j = i + 1; j < NP; j++) begin
        a = prod_t'($signed(state.cov[kf_tri(i, i)]));
        b = prod_t'($signed(state.cov[kf_tri(j, j)]));
        c = prod_t'($signed(state.cov[kf_tri(i, j)]));
        if (a * b - c * c < 0) minors_ok = 1'b0;
      end
    end
  endfunction

  // Zero d0 elements in the four-parameter fit
  function automatic logic d0_zero(kf_state_t state);
    d0_zero = FIT_D0 || (state.par[KfParMax-1] == '0);
    for (int unsigned i = 0; i < KfParMax; i++) begin
      if (!FIT_D0 && state.cov[kf_tri(i, KfParMax-1)] != '0) d0_zero = 1'b0;
    end
  endfunction

  // Zero covariance between the r-phi and the r-z parameters
  function automatic logic cross_zero(kf_state_t state);
    cross_zero = 1'b1;
    for (int unsigned i = 0; i < NP; i++) begin
      for (int unsigned j = 2; j < 4; j++) begin
        if (i != 2 && i != 3 && state.cov[kf_tri(i, j)] != '0) cross_zero = 1'b0;
      end
    end
  endfunction

  // Carry each request's tag and parent condition over the latency
  logic [KfLatency-1:0] valid_q;
  logic [KfLatency-1:0] parent_ok_q;
  logic [KfLatency-1:0] parent_first_q;
  logic [KfLatency-1:0][KfTagW-1:0] tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      parent_ok_q <= '0;
      parent_first_q <= '0;
    end else begin
      valid_q <= {valid_q[KfLatency-2:0], req_valid};
      parent_ok_q <= {parent_ok_q[KfLatency-2:0], diag_ok(req.state) && minors_ok(req.state)};
      parent_first_q <= {
        parent_first_q[KfLatency-2:0],
        cross_zero(req.state) && req.state.minor_mant == '0 && req.state.cov[kf_tri(2, 3)] == '0
      };
    end
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[KfLatency-2:0], req.tag};
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid == valid_q[KfLatency-1])
  else $error("result valid is not KfLatency cycles after its request");

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res.tag == tag_q[KfLatency-1])
  else $error("result tag %0h does not match request tag %0h", res.tag, tag_q[KfLatency-1]);

  a_variance_positive :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> diag_ok(res.state))
  else $error("variance not positive, tag %0h", res.tag);

  a_minors :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && parent_ok_q[KfLatency-1] && !res.state.sat |-> minors_ok(
      res.state
  ))
  else $error("2x2 principal minor negative, tag %0h", res.tag);

  a_minor_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res.state.minor_mant != '0 |-> parent_first_q[KfLatency-1] && cross_zero(
      res.state
  ))
  else $error("r-z minor carried outside the first update of the prior regime, tag %0h", res.tag);

  a_minor_normal :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res.state.minor_exp != '0 |-> res.state.minor_mant[KfMinorMantW-1])
  else $error("r-z minor mantissa not normalised, tag %0h", res.tag);

  a_d0_zero :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> d0_zero(res.state))
  else $error("d0 element not zero in the four-parameter fit, tag %0h", res.tag);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind otf_kfupd otf_kfupd_checks #(
    .FIT_D0(FIT_D0)
) u_checks (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(kf.req_valid),
    .req      (kf.req),
    .res_valid(kf.res_valid),
    .res      (kf.res)
);
