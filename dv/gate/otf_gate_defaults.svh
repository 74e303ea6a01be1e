// Power-on register values

// Copy bank_default() of otf_cfg_pkg, which the gate-level compile does not read
localparam logic [15:0] RefRadiusDefault = 16'h5140;
localparam logic [13:0] Chi2CutRphiDefault = 14'h0547;
localparam logic [13:0] Chi2CutRzDefault = 14'h05E1;

// Hit variances of one bank, layer 5 first
localparam logic [95:0] HitVarRphiDefault = {
  16'd43, 16'd65, 16'd108, 16'd139, 16'd284, 16'd557
};
localparam logic [95:0] HitVarZDefault = {
  16'd1475, 16'd1475, 16'd1475, 16'd164, 16'd164, 16'd164
};
