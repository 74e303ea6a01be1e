// Covariance invariants after every worker update

// The requests and results are watched in part, so the other fields stay unread
// verilator lint_off UNUSEDSIGNAL
module otf_kf_cov_checker
  import otf_pkg::*;
#(
    parameter bit FitD0 = 1'b0,
    parameter int unsigned Latency = otf_kf_pkg::KfLatency
) (
    input logic    clk,
    input logic    rst_n,
    input logic    req_valid,
    input kf_req_t req,
    input logic    res_valid,
    input kf_res_t res
);

  localparam int unsigned NumPar = FitD0 ? KfParMax : KfParMax - 1;
  localparam int unsigned ProdW = 2 * KfCovW + 1;

  typedef logic signed [KfCovW-1:0] cov_t;
  typedef logic signed [ProdW-1:0] prod_t;

  // Index of element (i, j) in the packed upper triangle
  function automatic int unsigned cov_index(int unsigned i, int unsigned j);
    return i * KfParMax - (i * (i - 1)) / 2 + (j - i);
  endfunction

  // Positive variances
  function automatic logic var_ok(kf_state_t state);
    var_ok = 1'b1;
    for (int unsigned i = 0; i < NumPar; i++) begin
      if (cov_t'(state.cov[cov_index(i, i)]) <= 0) var_ok = 1'b0;
    end
  endfunction

  // Nonnegative 2x2 principal minors, exact on the integers
  function automatic logic minors_ok(kf_state_t state);
    cov_t  a;
    cov_t  b;
    cov_t  c;
    prod_t minor;
    minors_ok = 1'b1;
    for (int unsigned i = 0; i < NumPar; i++) begin
      a = cov_t'(state.cov[cov_index(i, i)]);
      for (int unsigned j = i + 1; j < NumPar; j++) begin
        b = cov_t'(state.cov[cov_index(j, j)]);
        c = cov_t'(state.cov[cov_index(i, j)]);
        minor = prod_t'(a) * prod_t'(b) - prod_t'(c) * prod_t'(c);
        if (minor < 0) minors_ok = 1'b0;
      end
    end
  endfunction

  // Every d0 element is zero in the four-parameter fit
  function automatic logic d0_zero(kf_state_t state);
    d0_zero = (state.par[KfParMax-1] == '0);
    for (int unsigned i = 0; i < KfParMax; i++) begin
      if (state.cov[cov_index(i, KfParMax-1)] != '0) d0_zero = 1'b0;
    end
  endfunction

  // Carry the parent's condition alongside the update
  logic [Latency-1:0] parent_ok_q;
  logic [Latency-1:0] parent_valid_q;

  // Arm the checks once the reset has reached this unit, because every flop is random before it.
  // The initial value is legal here because the checker never reaches a netlist.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parent_ok_q <= '0;
      parent_valid_q <= '0;
    end else begin
      parent_ok_q <= {parent_ok_q[Latency-2:0], req_valid && var_ok(req.state) && minors_ok(req.state)};
      parent_valid_q <= {parent_valid_q[Latency-2:0], req_valid};
    end
  end

  logic parent_ok;
  assign parent_ok = parent_ok_q[Latency-1];

  a_res_follows_req :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) res_valid == parent_valid_q[Latency-1])
  else $error("worker result out of step with its request");

  // Skip the minors of a flagged child, as a_minors of otf_kfupd_checks does, because a flagged clamp of a
  // variance can lower a minor
  a_cov_invariant :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      res_valid && parent_ok |-> var_ok(res.state) && (res.state.sat || minors_ok(res.state)))
  else $error("covariance lost a positive variance or a nonnegative 2x2 minor, tag %0h", res.tag);

  if (!FitD0) begin : g_d0
    a_d0_zero :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) res_valid |-> d0_zero(res.state))
    else $error("d0 element nonzero in the four-parameter fit, tag %0h", res.tag);
  end

  c_update_checked :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) res_valid && parent_ok);

endmodule
