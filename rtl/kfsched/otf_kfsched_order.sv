// Layer order of a candidate

module otf_kfsched_order
  import otf_pkg::*;
  import otf_kfsched_pkg::*;
(
    input  logic [NumLayers-1:0][BinCountW-1:0] counts,
    output logic [    StepW-1:0]                steps,
    output logic [NumLayers-1:0][   LayerW-1:0] layers,
    output logic [NumLayers-1:0][BinCountW-1:0] hits
);

  logic [NumLayers-1:0] nonempty;
  logic [NumLayers-1:0][StepW-1:0] position;

  // Rank each layer by hit count, inner layer first on a tie
  always_comb begin
    for (int unsigned l = 0; l < NumLayers; l++) begin
      nonempty[l] = (counts[l] != '0);
    end
    for (int unsigned l = 0; l < NumLayers; l++) begin
      position[l] = '0;
      for (int unsigned m = 0; m < NumLayers; m++) begin
        if (m != l && nonempty[m] && ((counts[m] < counts[l]) || ((counts[m] == counts[l]) && (m < l)))) begin
          position[l] = position[l] + StepW'(1);
        end
      end
    end
  end

  // Place the layers at their ranks
  always_comb begin
    steps  = '0;
    layers = '0;
    hits   = '0;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      steps = steps + StepW'(nonempty[l]);
      for (int unsigned r = 0; r < NumLayers; r++) begin
        if (nonempty[l] && (position[l] == StepW'(r))) begin
          layers[r] = layers[r] | LayerW'(l);
          hits[r]   = hits[r] | counts[l];
        end
      end
    end
  end

endmodule
