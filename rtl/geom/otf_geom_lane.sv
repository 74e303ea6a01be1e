// Geometry lane

module otf_geom_lane
  import otf_pkg::*;
  import otf_geom_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  geom_bank_t  [        1:0] bank_cfg,
    input  logic                      in_valid,
    input  logic signed [LocalUW-1:0] in_u,
    input  logic signed [LocalVW-1:0] in_v,
    input  logic signed [  BendW-1:0] in_bend,
    input  logic        [HitIdxW-1:0] in_idx,
    input  logic                      in_bank,
    // The spare bits of the entry are stored for software only
    /* verilator lint_off UNUSEDSIGNAL */
    input  geom_entry_t               entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      out_valid,
    output logic        [HitIdxW-1:0] out_idx,
    output gpos_t                     out_pos,
    output ht_hit_t                   out_ht,
    output logic                      busy
);

  // Suffixes name the stage: in_valid is stage 1, entry is stage 3 and the outputs are stage 31

  localparam int unsigned StepW = HtStepW;
  localparam int unsigned PhitW = HtPhiW;
  localparam int unsigned ColCalcW = BendProdW - ColShift + 2;
  localparam int unsigned ZSumW = ZW + 3;
  localparam int unsigned PhitFullW = RowOffsetW + 1;

  // Saturation limits
  localparam logic signed [ZSumW-1:0] ZMax = ZSumW'(2 ** (ZW - 1) - 1);
  localparam logic signed [ZSumW-1:0] ZMin = -ZSumW'(2 ** (ZW - 1));
  localparam logic signed [ColCalcW-1:0] ColLast = ColCalcW'(NumCols - 1);
  localparam logic signed [RadiusProdW-1:0] RadiusMax = RadiusProdW'(2 ** RadiusW - 1);
  localparam logic signed [StepFullW-1:0] StepMax = StepFullW'(2 ** HtFracW - 1);
  localparam logic signed [StepFullW-1:0] StepMin = -StepMax;
  localparam logic signed [PhitFullW-1:0] PhitMax = PhitFullW'(2 ** (PhitW - 1) - 1);
  localparam logic signed [PhitFullW-1:0] PhitMin = -PhitFullW'(2 ** (PhitW - 1));

  // Multiply addends
  localparam logic signed [BendProdW-1:0] ColAddend = BendProdW'(HalfCols) <<< ColShift;
  localparam logic signed [RadiusProdW-1:0] RadiusAddend = RadiusProdW'(1) <<< (RadiusShift - 1);
  localparam logic signed [RowProdW-1:0] RowAddend =
      (RowProdW'(HalfRows) <<< (HtFracW + RowShift)) + (RowProdW'(1) <<< (RowShift - 1));
  localparam logic signed [StepProdW-1:0] StepAddend = StepProdW'(1) <<< (StepShift - 1);

  typedef struct packed {
    logic signed [LocalUW-1:0] u;
    logic signed [LocalVW-1:0] v;
    logic signed [BendW-1:0]   bend;
  } local_t;

  typedef struct packed {
    logic [ColW-1:0] col_lo;
    logic [ColW-1:0] col_hi;
    logic win_valid;
  } window_t;

  local_t local_s1;
  local_t local_s3;

  logic bank_s3;
  logic bank_s5;
  logic bank_s24;
  logic bank_s25;
  logic bank_s27;

  logic [PhiW-1:0] sector_phi_s3;
  logic [BendTolW-1:0] bend_tol_s5;
  logic [ScaleW-1:0] phi_row_scale_s25;
  logic [RadiusW-1:0] ref_radius_s27;
  logic [ScaleW-1:0] col_step_scale_s28;

  logic signed [LocalProdW-1:0] x_addend;
  logic signed [LocalProdW-1:0] y_addend;
  logic signed [LocalProdW-1:0] x_prod_s5;
  logic signed [LocalProdW-1:0] y_prod_s5;
  logic signed [BendProdW-1:0] bend_prod_s5;

  logic signed [ZSumW-1:0] v_term;
  logic signed [ZSumW-1:0] z_sum;
  logic signed [ZSumW-1:0] z_round;
  logic signed [ZW-1:0] z_s4;
  logic signed [ZW-1:0] z_s31;

  logic [AngleW-1:0] angle_start;
  logic [AngleW-1:0] angle_s4;
  logic [AngleW-1:0] angle_s5;

  logic signed [CordicW-1:0] x_start;
  logic signed [CordicW-1:0] y_start;
  logic signed [CordicW-1:0] x_s25;
  // The guard bits of the angle end at the truncation to phi
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AngleW-1:0] angle_s25;
  /* verilator lint_on UNUSEDSIGNAL */

  logic signed [ColCalcW-1:0] col_centre;
  logic signed [ColCalcW-1:0] col_low;
  logic signed [ColCalcW-1:0] col_high;
  window_t window_s6;
  window_t window_s31;

  logic [RadiusRawW-1:0] radius_raw;
  logic signed [RadiusProdW-1:0] radius_prod_s27;
  logic signed [PhiW-1:0] phi_s25;
  logic signed [PhiW-1:0] phi_s31;
  logic signed [RowProdW-1:0] row_prod_s27;

  logic signed [RadiusProdW-1:0] radius_shift;
  logic [RadiusW-1:0] radius_sat;
  logic [RadiusW-1:0] radius_s28;
  logic [RadiusW-1:0] radius_s31;
  logic signed [RadiusW:0] radius_diff_s28;
  logic signed [RowOffsetW-1:0] row_offset_s28;
  logic signed [RowOffsetW-1:0] row_offset_s30;

  logic signed [StepProdW-1:0] step_prod_s30;
  logic signed [StepFullW-1:0] step_full;
  logic signed [StepW-1:0] step;
  logic signed [PhitFullW-1:0] phit_full;
  logic signed [PhitW-1:0] phit_s31;
  logic signed [StepW-1:0] step_s31;

  // Carry the local coordinates to the entry
  assign local_s1 = '{u: in_u, v: in_v, bend: in_bend};

  otf_geom_delay #(
      .Width($bits(local_t)),
      .Depth(2)
  ) u_local_delay (
      .clk(clk),
      .in (local_s1),
      .out(local_s3)
  );

  // Carry the bank bit to each stage that reads a setting
  otf_geom_delay #(
      .Width(1),
      .Depth(2)
  ) u_bank_delay3 (
      .clk(clk),
      .in (in_bank),
      .out(bank_s3)
  );

  otf_geom_delay #(
      .Width(1),
      .Depth(2)
  ) u_bank_delay5 (
      .clk(clk),
      .in (bank_s3),
      .out(bank_s5)
  );

  otf_geom_delay #(
      .Width(1),
      .Depth(CordicIters - 1)
  ) u_bank_delay24 (
      .clk(clk),
      .in (bank_s5),
      .out(bank_s24)
  );

  otf_geom_delay #(
      .Width(1),
      .Depth(1)
  ) u_bank_delay25 (
      .clk(clk),
      .in (bank_s24),
      .out(bank_s25)
  );

  otf_geom_delay #(
      .Width(1),
      .Depth(2)
  ) u_bank_delay27 (
      .clk(clk),
      .in (bank_s25),
      .out(bank_s27)
  );

  assign sector_phi_s3 = bank_cfg[bank_s3].sector_phi;
  assign bend_tol_s5 = bank_cfg[bank_s5].bend_tol;
  assign ref_radius_s27 = bank_cfg[bank_s27].ref_radius;

  // Select both scales a stage early, so the bank multiplexer stays out of the multiplier stages
  always_ff @(posedge clk) begin
    phi_row_scale_s25  <= bank_cfg[bank_s24].phi_row_scale;
    col_step_scale_s28 <= bank_cfg[bank_s27].col_step_scale;
  end

  // Place the hit in the quadrant frame, centre plus the offset along u
  assign x_addend = (LocalProdW'(entry.xc) <<< (LocalShift + CentreShift))
      + (LocalProdW'(1) <<< (LocalShift - 1));
  assign y_addend = (LocalProdW'(entry.yc) <<< (LocalShift + CentreShift))
      + (LocalProdW'(1) <<< (LocalShift - 1));

  otf_geom_mul #(
      .AW(LocalUW),
      .BW(DirW),
      .PW(LocalProdW)
  ) u_x_mul (
      .clk   (clk),
      .a     (local_s3.u),
      .b     (entry.cu),
      .addend(x_addend),
      .p     (x_prod_s5)
  );

  otf_geom_mul #(
      .AW(LocalUW),
      .BW(DirW),
      .PW(LocalProdW)
  ) u_y_mul (
      .clk   (clk),
      .a     (local_s3.u),
      .b     (entry.su),
      .addend(y_addend),
      .p     (y_prod_s5)
  );

  // Scale the bend to a column counted from the low edge
  otf_geom_mul #(
      .AW(BendW),
      .BW(BendScaleW),
      .PW(BendProdW)
  ) u_bend_mul (
      .clk   (clk),
      .a     (local_s3.bend),
      .b     (entry.bend_scale),
      .addend(ColAddend),
      .p     (bend_prod_s5)
  );

  // Add v to the centre z, negated when flipped and rounded to the z LSB
  assign v_term = ZSumW'(local_s3.v) ^ {ZSumW{entry.v_flip}};
  assign z_sum = (ZSumW'(entry.zc) <<< ZShift) + v_term + (ZSumW'(1) <<< (ZShift - 1))
      + ZSumW'(entry.v_flip);
  assign z_round = z_sum >>> ZShift;

  always_ff @(posedge clk) begin
    if (z_round > ZMax) z_s4 <= ZW'(ZMax);
    else if (z_round < ZMin) z_s4 <= ZW'(ZMin);
    else z_s4 <= ZW'(z_round);
  end

  // Start the angle at the quadrant minus the sector centre, plus the rounding of the final truncation
  assign angle_start = {entry.quad, (AngleW - QuadW)'(0)} - {sector_phi_s3, AngleGuardW'(0)}
      + AngleW'(2 ** (AngleGuardW - 1));

  always_ff @(posedge clk) begin
    angle_s4 <= angle_start;
    angle_s5 <= angle_s4;
  end

  // Turn the vector to the x axis
  assign x_start = CordicW'(x_prod_s5 >>> LocalShift);
  assign y_start = CordicW'(y_prod_s5 >>> LocalShift);

  otf_geom_cordic u_cordic (
      .clk      (clk),
      .x_in     (x_start),
      .y_in     (y_start),
      .angle_in (angle_s5),
      .x_out    (x_s25),
      .angle_out(angle_s25)
  );

  // Open the bend window and clamp it to the array
  assign col_centre = ColCalcW'(bend_prod_s5 >>> ColShift);
  assign col_low = col_centre - $signed(ColCalcW'(bend_tol_s5));
  assign col_high = col_centre + $signed(ColCalcW'(bend_tol_s5));

  always_ff @(posedge clk) begin
    window_s6.win_valid <= !col_high[ColCalcW-1] && (col_low <= ColLast);
    if (col_low[ColCalcW-1]) window_s6.col_lo <= '0;
    else if (col_low > ColLast) window_s6.col_lo <= ColW'(ColLast);
    else window_s6.col_lo <= ColW'(col_low);
    if (col_high[ColCalcW-1]) window_s6.col_hi <= '0;
    else if (col_high > ColLast) window_s6.col_hi <= ColW'(ColLast);
    else window_s6.col_hi <= ColW'(col_high);
  end

  // Remove the CORDIC gain and scale phi to rows
  assign radius_raw = x_s25[CordicW-1] ? '0 : RadiusRawW'(x_s25 >>> RadiusRawShift);
  assign phi_s25 = angle_s25[AngleW-1:AngleGuardW];

  otf_geom_mul #(
      .AW     (RadiusRawW),
      .BW     (16),
      .PW     (RadiusProdW),
      .ASigned(1'b0),
      .BSigned(1'b0)
  ) u_radius_mul (
      .clk   (clk),
      .a     (radius_raw),
      .b     (CordicGainInv),
      .addend(RadiusAddend),
      .p     (radius_prod_s27)
  );

  otf_geom_mul #(
      .AW     (PhiW),
      .BW     (ScaleW),
      .PW     (RowProdW),
      .BSigned(1'b0)
  ) u_row_mul (
      .clk   (clk),
      .a     (phi_s25),
      .b     (phi_row_scale_s25),
      .addend(RowAddend),
      .p     (row_prod_s27)
  );

  // Saturate r and take its distance from the reference radius
  assign radius_shift = radius_prod_s27 >>> RadiusShift;
  assign radius_sat   = (radius_shift > RadiusMax) ? '1 : RadiusW'(radius_shift);

  always_ff @(posedge clk) begin
    radius_s28 <= radius_sat;
    radius_diff_s28 <= $signed({1'b0, radius_sat}) - $signed({1'b0, ref_radius_s27});
    row_offset_s28 <= RowOffsetW'(row_prod_s27 >>> RowShift);
  end

  otf_geom_mul #(
      .AW     (RadiusW + 1),
      .BW     (ScaleW),
      .PW     (StepProdW),
      .BSigned(1'b0)
  ) u_step_mul (
      .clk   (clk),
      .a     (radius_diff_s28),
      .b     (col_step_scale_s28),
      .addend(StepAddend),
      .p     (step_prod_s30)
  );

  otf_geom_delay #(
      .Width(RowOffsetW),
      .Depth(2)
  ) u_row_offset_delay (
      .clk(clk),
      .in (row_offset_s28),
      .out(row_offset_s30)
  );

  // Clamp the step and move phiT to the left edge of column 0
  // The step stops at one row rather than at the field width, because a Hough column can mark
  // only two rows. phiT is formed from the clamped step, so column 16 keeps the hit's own phi.
  assign step_full = StepFullW'(step_prod_s30 >>> StepShift);

  always_comb begin
    if (step_full > StepMax) step = StepW'(StepMax);
    else if (step_full < StepMin) step = StepW'(StepMin);
    else step = StepW'(step_full);
  end

  assign phit_full = PhitFullW'(row_offset_s30) - (PhitFullW'(step) <<< $clog2(HalfCols));

  always_ff @(posedge clk) begin
    step_s31 <= step;
    if (phit_full > PhitMax) phit_s31 <= PhitW'(PhitMax);
    else if (phit_full < PhitMin) phit_s31 <= PhitW'(PhitMin);
    else phit_s31 <= PhitW'(phit_full);
  end

  // Align the early results with the output
  otf_geom_delay #(
      .Width(ZW),
      .Depth(GeomLatency - 4)
  ) u_z_delay (
      .clk(clk),
      .in (z_s4),
      .out(z_s31)
  );

  otf_geom_delay #(
      .Width($bits(window_t)),
      .Depth(GeomLatency - 6)
  ) u_window_delay (
      .clk(clk),
      .in (window_s6),
      .out(window_s31)
  );

  otf_geom_delay #(
      .Width(PhiW),
      .Depth(GeomLatency - 25)
  ) u_phi_delay (
      .clk(clk),
      .in (phi_s25),
      .out(phi_s31)
  );

  otf_geom_delay #(
      .Width(RadiusW),
      .Depth(GeomLatency - 28)
  ) u_radius_delay (
      .clk(clk),
      .in (radius_s28),
      .out(radius_s31)
  );

  otf_geom_delay #(
      .Width(HitIdxW),
      .Depth(GeomLatency - 1)
  ) u_idx_delay (
      .clk(clk),
      .in (in_idx),
      .out(out_idx)
  );

  otf_geom_valid_pipe #(
      .Width(1),
      .Depth(GeomLatency - 1)
  ) u_valid_pipe (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (in_valid),
      .out  (out_valid),
      .busy (busy)
  );

  // Drive the outputs
  assign out_pos.r = radius_s31;
  assign out_pos.phi = phi_s31;
  assign out_pos.z = z_s31;
  assign out_ht.idx = out_idx;
  assign out_ht.phit = phit_s31;
  assign out_ht.step = step_s31;
  assign out_ht.col_lo = window_s31.col_lo;
  assign out_ht.col_hi = window_s31.col_hi;
  assign out_ht.win_valid = window_s31.win_valid;

endmodule
