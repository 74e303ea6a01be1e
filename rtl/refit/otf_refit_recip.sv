// Reciprocal table of the variance mantissa

module otf_refit_recip
  import otf_refit_pkg::*;
(
    input  logic                   clk,
    input  logic [            7:0] idx,
    output logic [RefitRecipW-1:0] y
);

  localparam int unsigned Entries = 256;

  typedef logic [RefitRecipW-1:0] table_t[Entries];

  // Round 2^25 / mv for mv = 256 + idx, limited to 17 bits
  function automatic table_t build_table();
    table_t t;
    for (int unsigned i = 0; i < Entries; i++) begin
      longint unsigned mv;
      longint unsigned value;
      mv = 64'(Entries + i);
      value = ((64'd1 << 26) + mv) / (2 * mv);
      if (value > 64'd131071) value = 64'd131071;
      t[i] = RefitRecipW'(value);
    end
    return t;
  endfunction

  localparam table_t Table = build_table();

  always_ff @(posedge clk) begin
    y <= Table[idx];
  end

endmodule
