// Vertex finder formats and constants

// Each module of the unit takes part of this package
// verilator lint_off UNUSEDPARAM
package otf_pvfind_pkg;
  import otf_pkg::*;

  // Histogram entry and track contribution
  localparam int unsigned PvOffsetW = 8;
  localparam int unsigned PvProductW = PvWeightW + PvOffsetW;
  localparam int unsigned PvWindowMax = 7;

  typedef struct packed {
    logic [PvSumW-1:0]   weight;
    logic [PvZSumW-1:0]  zsum;
    logic [PvCountW-1:0] count;
  } pv_bin_t;

  // Window sums of the chosen window
  localparam int unsigned PvWeightSumW = 15;
  localparam int unsigned PvZTotalW = 23;
  localparam int unsigned PvLeverW = 17;
  localparam int unsigned PvMomentW = 25;
  localparam int unsigned PvLeadW = 4;

  // Reciprocal and Newton step
  localparam int unsigned PvRecipIndexW = 8;
  localparam int unsigned PvRecipEntries = 1 << PvRecipIndexW;
  localparam int unsigned PvRecipW = 17;
  localparam int unsigned PvNewtonW = 18;
  localparam int unsigned PvCheckW = PvWeightSumW + PvRecipW;
  localparam int unsigned PvQuotientW = PvMomentW + PvNewtonW - 16;
  localparam int unsigned PvZW = 16;

  // Stage counts, from the transfer of a trailer to its last bin update and then through the search
  localparam int unsigned PvHistLatency = 3;
  localparam int unsigned PvWindowLatency = 2;
  localparam int unsigned PvMaxLatency = 4;
  localparam int unsigned PvPickLatency = 5;
  localparam int unsigned PvMeanLatency = 12;

  typedef logic [PvRecipEntries-1:0][PvRecipW-1:0] pv_recip_table_t;

  // Build the table at elaboration, entry j = floor(2^26 / (513 + 2j) + 1/2)
  function automatic pv_recip_table_t pv_recip_table();
    pv_recip_table_t table_value;
    for (int j = 0; j < PvRecipEntries; j++) begin
      longint divisor;
      divisor = 64'(513 + 2 * j);
      table_value[j] = PvRecipW'(((64'd1 << 27) + divisor) / (2 * divisor));
    end
    return table_value;
  endfunction

  localparam pv_recip_table_t PvRecipTable = pv_recip_table();

endpackage
// verilator lint_on UNUSEDPARAM
