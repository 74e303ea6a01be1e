// Kalman worker synthesis wrapper

module otf_syn_kfupd
  import otf_pkg::*;
#(
    parameter bit FIT_D0 = 1'b1
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic    [1:0][  RadiusW-1:0]                         cfg_ref_radius,
    input  logic    [1:0][NumLayers-1:0][  HitVarW-1:0]          cfg_hit_var_rphi,
    input  logic    [1:0][NumLayers-1:0][  HitVarW-1:0]          cfg_hit_var_z,
    input  logic    [1:0][NumLayers-1:0][MsBuckets-1:0][MsW-1:0] cfg_ms_rphi,
    input  logic    [1:0][NumLayers-1:0][MsBuckets-1:0][MsW-1:0] cfg_ms_z,
    input  logic                                                 kf_req_valid,
    input  kf_req_t                                              kf_req,
    output logic                                                 kf_res_valid,
    output kf_res_t                                              kf_res
);

  otf_cfg_if cfg_if ();
  otf_kf_if kf_if ();

  // Configuration fields read by the unit, the rest tied off
  assign cfg_if.enable = 1'b0;
  assign cfg_if.active_bank = 1'b0;
  assign cfg_if.blk_layer = '0;
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      cfg_if.bank[b] = '0;
      cfg_if.bank[b].ref_radius = cfg_ref_radius[b];
      cfg_if.bank[b].hit_var_rphi = cfg_hit_var_rphi[b];
      cfg_if.bank[b].hit_var_z = cfg_hit_var_z[b];
      cfg_if.bank[b].ms_rphi = cfg_ms_rphi[b];
      cfg_if.bank[b].ms_z = cfg_ms_z[b];
    end
  end

  // Update requests and results
  assign kf_if.req_valid = kf_req_valid;
  assign kf_if.req = kf_req;
  assign kf_res_valid = kf_if.res_valid;
  assign kf_res = kf_if.res;

  otf_kfupd #(
      .FIT_D0(FIT_D0)
  ) u_kfupd (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_if),
      .kf   (kf_if)
  );

endmodule
