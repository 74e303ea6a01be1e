// Geometry unit definitions

package otf_geom_pkg;
  import otf_pkg::*;

  // Pipeline depth from lane input to geo output
  localparam int unsigned GeomLatency = 31;

  // Module table entry
  localparam int unsigned CentreW = 24;
  localparam int unsigned DirW = 16;
  localparam int unsigned BendScaleW = 16;
  localparam int unsigned QuadW = 2;

  typedef struct packed {
    logic [10:0] spare;
    logic v_flip;
    logic [QuadW-1:0] quad;
    logic signed [BendScaleW-1:0] bend_scale;
    logic signed [ZW-1:0] zc;
    logic signed [DirW-1:0] su;
    logic signed [DirW-1:0] cu;
    logic signed [CentreW-1:0] yc;
    logic signed [CentreW-1:0] xc;
  } geom_entry_t;

  // Banked settings used by geom
  localparam int unsigned ScaleW = 16;
  localparam int unsigned BendTolW = 3;

  typedef struct packed {
    logic [PhiW-1:0] sector_phi;
    logic [RadiusW-1:0] ref_radius;
    logic [ScaleW-1:0] phi_row_scale;
    logic [ScaleW-1:0] col_step_scale;
    logic [BendTolW-1:0] bend_tol;
  } geom_bank_t;

  // CORDIC words: x and y LSB 2^-13 mm, angle 2^24 per turn
  localparam int unsigned CordicIters = 20;
  localparam int unsigned CordicW = 28;
  localparam int unsigned AngleW = 24;
  localparam int unsigned AngleGuardW = AngleW - PhiW;

  // atan(2^-i) in angle units, rounded to nearest
  localparam logic [AngleW-1:0] CordicAtan[CordicIters] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81,
      24'd41,
      24'd20,
      24'd10,
      24'd5
  };

  // round(2^16 / K) for 20 iterations
  localparam logic [15:0] CordicGainInv = 16'd39797;

  // Radius before gain removal, LSB 2^-9 mm
  localparam int unsigned RadiusRawW = 23;

  // Fixed-point shifts and widths of the arithmetic
  localparam int unsigned CentreShift = 2;
  localparam int unsigned ZShift = 2;
  localparam int unsigned RadiusRawShift = 4;
  localparam int unsigned LocalShift = 9;
  localparam int unsigned RadiusShift = 20;
  localparam int unsigned RowShift = 12;
  localparam int unsigned StepShift = 16;
  localparam int unsigned ColShift = 11;
  localparam int unsigned HalfRows = NumRows / 2;
  localparam int unsigned HalfCols = NumCols / 2;

  localparam int unsigned LocalProdW = CentreW + LocalShift + 3;
  localparam int unsigned BendProdW = BendW + BendScaleW + 1;
  localparam int unsigned RadiusProdW = RadiusRawW + 16 + 1;
  localparam int unsigned RowProdW = PhiW + ScaleW + 2;
  localparam int unsigned StepProdW = RadiusW + 1 + ScaleW + 1;
  localparam int unsigned RowOffsetW = RowProdW - RowShift;
  localparam int unsigned StepFullW = StepProdW - StepShift;

endpackage
