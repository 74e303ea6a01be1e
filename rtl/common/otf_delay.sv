// Data delay line without reset

module otf_delay #(
    parameter int unsigned W = 1,
    parameter int unsigned N = 1
) (
    input  logic         clk,
    input  logic [W-1:0] d,
    output logic [W-1:0] q
);

  if (N == 0) begin : g_wire
    assign q = d;
  end else begin : g_regs
    logic [N-1:0][W-1:0] pipe_q;

    // Shift the line by one stage per cycle
    always_ff @(posedge clk) begin
      pipe_q[0] <= d;
      for (int unsigned s = 1; s < N; s++) pipe_q[s] <= pipe_q[s-1];
    end

    assign q = pipe_q[N-1];
  end

endmodule
