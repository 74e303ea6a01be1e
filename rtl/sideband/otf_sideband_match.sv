// Sideband match of one own track against a held neighbour event

module otf_sideband_match
  import otf_pkg::*;
#(
    parameter int unsigned AddrW = 8,
    localparam int unsigned HoldCountW = $clog2(SbCap + 1)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    in_valid,
    input  sb_track_t                               in_beat,
    input  logic                                    in_side,
    input  logic      [  AddrW-1:0]                 in_addr,
    input  logic      [SbSides-1:0]                 side_ready,
    input  logic      [SbSides-1:0][HoldCountW-1:0] hold_count,
    input  sb_track_t [SbSides-1:0][     SbCap-1:0] hold_tracks,
    input  logic      [SbQoptW-1:0]                 tol_qopt,
    input  logic      [ SbPhiW-1:0]                 tol_phi0,
    input  logic      [ SbCotW-1:0]                 tol_cot,
    input  logic      [   SbZW-1:0]                 tol_z0,
    output logic                                    out_valid,
    output logic      [  AddrW-1:0]                 out_addr,
    output logic                                    out_remove
);

  // Differences of the beat fields, one bit wider than their sum or difference can reach
  localparam int unsigned DqW = SbQoptW + 1;
  localparam int unsigned DpW = SbPhiW + 2;
  localparam int unsigned DcW = SbCotW + 1;
  localparam int unsigned DzW = SbZW + 1;
  localparam int unsigned SumW = SbPhiW + 1;

  typedef struct packed {
    logic signed [DqW-1:0] dq;
    logic signed [DpW-1:0] dp;
    logic signed [DcW-1:0] dc;
    logic signed [DzW-1:0] dz;
    logic signed [SumW-1:0] phi_sum;
    logic valid;
  } diff_t;

  // Own track stage, without reading the reserved bits of the beat
  logic own_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  sb_track_t own_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic own_side_q;
  logic [AddrW-1:0] own_addr_q;

  // Difference stage
  logic diff_valid_q;
  logic diff_side_q;
  logic [AddrW-1:0] diff_addr_q;
  diff_t [SbCap-1:0] diff_q;

  // Tolerance stage
  logic hit_valid_q;
  logic [AddrW-1:0] hit_addr_q;
  logic [SbCap-1:0] hit_q;

  // Absolute value within a tolerance, as -tol <= d <= tol
  function automatic logic in_tolerance(input logic signed [DpW:0] value,
                                        input logic [SbPhiW-1:0] tol);
    logic signed [DpW:0] limit;
    limit = $signed({{(DpW + 1 - SbPhiW) {1'b0}}, tol});
    return (value <= limit) && (value >= -limit);
  endfunction

  // Register the own track
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_valid_q <= 1'b0;
    end else begin
      own_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      own_q <= in_beat;
      own_side_q <= in_side;
      own_addr_q <= in_addr;
    end
  end

  // Take the four differences and the phi0 sum against every held track of the side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_q <= 1'b0;
    end else begin
      diff_valid_q <= own_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (own_valid_q) begin
      diff_side_q <= own_side_q;
      diff_addr_q <= own_addr_q;
    end
  end

  for (genvar entry = 0; entry < SbCap; entry++) begin : g_diff
    /* verilator lint_off UNUSEDSIGNAL */
    sb_track_t held;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [DpW-1:0] offset;

    assign held   = hold_tracks[own_side_q][entry];
    assign offset = (own_side_q == 1'(SbSideLo)) ? -DpW'(SectorPhi0) : DpW'(SectorPhi0);

    always_ff @(posedge clk) begin
      if (own_valid_q) begin
        diff_q[entry].dq <= DqW'(own_q.qopt) - DqW'(held.qopt);
        diff_q[entry].dp <= DpW'(own_q.phi0) - DpW'(held.phi0) + offset;
        diff_q[entry].dc <= DcW'(own_q.cot_theta) - DcW'(held.cot_theta);
        diff_q[entry].dz <= DzW'(own_q.z0) - DzW'(held.z0);
        diff_q[entry].phi_sum <= SumW'(own_q.phi0) + SumW'(held.phi0);
        diff_q[entry].valid <= side_ready[own_side_q] &&
            (HoldCountW'(entry) < hold_count[own_side_q]);
      end
    end
  end

  // Compare with the tolerances and keep the pairs that belong to the neighbour
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_valid_q <= 1'b0;
    end else begin
      hit_valid_q <= diff_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (diff_valid_q) hit_addr_q <= diff_addr_q;
  end

  for (genvar entry = 0; entry < SbCap; entry++) begin : g_hit
    logic sum_le_zero;
    logic neighbour_owns;

    assign sum_le_zero = (diff_q[entry].phi_sum < 0) || (diff_q[entry].phi_sum == '0);
    assign neighbour_owns = (diff_side_q == 1'(SbSideLo)) ? sum_le_zero : !sum_le_zero;

    always_ff @(posedge clk) begin
      if (diff_valid_q) begin
        hit_q[entry] <= diff_q[entry].valid && neighbour_owns &&
            in_tolerance((DpW + 1)'(diff_q[entry].dq), SbPhiW'(tol_qopt)) &&
            in_tolerance((DpW + 1)'(diff_q[entry].dp), tol_phi0) &&
            in_tolerance((DpW + 1)'(diff_q[entry].dc), SbPhiW'(tol_cot)) &&
            in_tolerance((DpW + 1)'(diff_q[entry].dz), SbPhiW'(tol_z0));
      end
    end
  end

  // Remove the track when any held track matches it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= hit_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_valid_q) begin
      out_addr   <= hit_addr_q;
      out_remove <= |hit_q;
    end
  end

endmodule
