// Sideband match of one own track against the held tracks of a side

module otf_sideband_match
  import otf_pkg::*;
#(
    parameter int unsigned SIDE = SbSideLo,
    parameter int unsigned IndexW = 5,
    localparam int unsigned HoldCountW = $clog2(SbCap + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  sb_track_t                  in_beat,
    input  logic      [    IndexW-1:0] in_index,
    input  logic      [HoldCountW-1:0] hold_count,
    input  sb_track_t [     SbCap-1:0] hold_tracks,
    input  logic      [   SbQoptW-1:0] tol_qopt,
    input  logic      [    SbPhiW-1:0] tol_phi0,
    input  logic      [    SbCotW-1:0] tol_cot,
    input  logic      [      SbZW-1:0] tol_z0,
    output logic                       out_valid,
    output logic      [    IndexW-1:0] out_index,
    output logic      [     SbCap-1:0] out_match,
    output logic      [     SbCap-1:0] out_theirs
);

  // Differences of the beat fields, wide enough that none can overflow
  localparam int unsigned DqW = SbQoptW + 1;
  localparam int unsigned DpW = SbPhiW + 2;
  localparam int unsigned DcW = SbCotW + 1;
  localparam int unsigned DzW = SbZW + 1;
  localparam int unsigned SumW = SbPhiW + 1;
  localparam int unsigned CmpW = DpW + 1;

  // Frame shift of the neighbour's phi0 into the own frame
  localparam logic signed [DpW-1:0] Offset = (SIDE == SbSideLo) ? DpW'(SectorPhi0) : -DpW'(SectorPhi0);

  typedef struct packed {
    logic signed [DqW-1:0] dq;
    logic signed [DpW-1:0] dp;
    logic signed [DcW-1:0] dc;
    logic signed [DzW-1:0] dz;
    logic signed [SumW-1:0] phi_sum;
    logic valid;
  } diff_t;

  // Own track stage, without the reserved bits of the beat
  logic own_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  sb_track_t own_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexW-1:0] own_index_q;

  // Difference stage
  logic diff_valid_q;
  logic [IndexW-1:0] diff_index_q;
  diff_t [SbCap-1:0] diff_q;

  // Absolute value within a tolerance, as -tol <= d <= tol
  function automatic logic in_tolerance(input logic signed [CmpW-1:0] value,
                                        input logic [SbPhiW-1:0] tol);
    logic signed [CmpW-1:0] limit;
    limit = $signed({{(CmpW - SbPhiW) {1'b0}}, tol});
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
      own_index_q <= in_index;
    end
  end

  // Take the four differences and the phi0 sum against every held track
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_q <= 1'b0;
    end else begin
      diff_valid_q <= own_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (own_valid_q) diff_index_q <= own_index_q;
  end

  for (genvar entry = 0; entry < SbCap; entry++) begin : g_diff
    /* verilator lint_off UNUSEDSIGNAL */
    sb_track_t held;
    /* verilator lint_on UNUSEDSIGNAL */

    assign held = hold_tracks[entry];

    always_ff @(posedge clk) begin
      if (own_valid_q) begin
        diff_q[entry].dq <= DqW'(own_q.qopt) - DqW'(held.qopt);
        diff_q[entry].dp <= DpW'(own_q.phi0) - DpW'(held.phi0) + Offset;
        diff_q[entry].dc <= DcW'(own_q.cot_theta) - DcW'(held.cot_theta);
        diff_q[entry].dz <= DzW'(own_q.z0) - DzW'(held.z0);
        diff_q[entry].phi_sum <= SumW'(own_q.phi0) + SumW'(held.phi0);
        diff_q[entry].valid <= HoldCountW'(entry) < hold_count;
      end
    end
  end

  // Compare with the tolerances and find the pairs that belong to the neighbour
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= diff_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (diff_valid_q) out_index <= diff_index_q;
  end

  for (genvar entry = 0; entry < SbCap; entry++) begin : g_hit
    logic sum_le_zero;

    assign sum_le_zero = (diff_q[entry].phi_sum < 0) || (diff_q[entry].phi_sum == '0);

    always_ff @(posedge clk) begin
      if (diff_valid_q) begin
        out_match[entry] <= diff_q[entry].valid && in_tolerance(
            CmpW'(diff_q[entry].dq), SbPhiW'(tol_qopt)
        ) && in_tolerance(
            CmpW'(diff_q[entry].dp), tol_phi0
        ) && in_tolerance(
            CmpW'(diff_q[entry].dc), SbPhiW'(tol_cot)
        ) && in_tolerance(
            CmpW'(diff_q[entry].dz), SbPhiW'(tol_z0)
        );
        out_theirs[entry] <= (SIDE == SbSideLo) ? sum_le_zero : !sum_le_zero;
      end
    end
  end

endmodule
