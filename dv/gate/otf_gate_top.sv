// Top netlist under the RTL name

module otf_top #(
    parameter  bit          FIT_D0         = 1'b0,
    parameter  bit          HIT_DROP_REFIT = 1'b0,
    localparam int unsigned NumLinks       = 12
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      presetn,
    input  logic [NumLinks-1:0][63:0] link_tdata,
    input  logic [NumLinks-1:0]       link_tvalid,
    input  logic [NumLinks-1:0]       link_tlast,
    output logic [NumLinks-1:0]       link_tready,
    output logic [       127:0]       trk_tdata,
    output logic                      trk_tvalid,
    output logic                      trk_tlast,
    input  logic                      trk_tready,
    output logic [         1:0][63:0] sb_tx_tdata,
    output logic [         1:0]       sb_tx_tvalid,
    output logic [         1:0]       sb_tx_tlast,
    input  logic [         1:0][63:0] sb_rx_tdata,
    input  logic [         1:0]       sb_rx_tvalid,
    input  logic [         1:0]       sb_rx_tlast,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [        15:0]       paddr,
    input  logic [        31:0]       pwdata,
    input  logic [         3:0]       pstrb,
    input  logic [         2:0]       pprot,
    output logic                      pready,
    output logic [        31:0]       prdata,
    output logic                      pslverr
);

  // Stop on a build other than the synthesized one
  if (FIT_D0 || HIT_DROP_REFIT) begin : g_build
    $fatal(1, "otf_top netlist: synthesized with FIT_D0 = 0 and HIT_DROP_REFIT = 0");
  end

  otf_top_netlist u_netlist (
      .clk         (clk),
      .rst_n       (rst_n),
      .presetn     (presetn),
      .link_tdata  (link_tdata),
      .link_tvalid (link_tvalid),
      .link_tlast  (link_tlast),
      .link_tready (link_tready),
      .trk_tdata   (trk_tdata),
      .trk_tvalid  (trk_tvalid),
      .trk_tlast   (trk_tlast),
      .trk_tready  (trk_tready),
      .sb_tx_tdata (sb_tx_tdata),
      .sb_tx_tvalid(sb_tx_tvalid),
      .sb_tx_tlast (sb_tx_tlast),
      .sb_rx_tdata (sb_rx_tdata),
      .sb_rx_tvalid(sb_rx_tvalid),
      .sb_rx_tlast (sb_rx_tlast),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .pready      (pready),
      .prdata      (prdata),
      .pslverr     (pslverr)
  );

endmodule
