// Fixed delay through a two-port RAM

module otf_hold #(
    parameter int unsigned W = 64,
    parameter int unsigned N = 16,
    localparam int unsigned Depth = 1 << $clog2(N),
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [W-1:0] d,
    output logic [W-1:0] q
);

  if (N < 2) begin : g_too_short
    $error("otf_hold: a delay of %0d cycles is below the RAM read latency plus one", N);
  end

  // Write every cycle and read the entry written N - 1 cycles earlier
  logic [AddrW-1:0] wptr_q;
  logic [AddrW-1:0] raddr;

  always_ff @(posedge clk) begin
    if (!rst_n) wptr_q <= '0;
    else wptr_q <= wptr_q + 1'b1;
  end

  assign raddr = wptr_q - AddrW'(N - 1);

  otf_ram_1r1w #(
      .Depth(Depth),
      .Width(W)
  ) u_ram (
      .clk  (clk),
      .we   (1'b1),
      .waddr(wptr_q),
      .wdata(d),
      .re   (1'b1),
      .raddr(raddr),
      .rdata(q)
  );

endmodule
