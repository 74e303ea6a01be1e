// Kalman scheduler entry table of one lane

module otf_kfsched_ctx
  import otf_pkg::*;
  import otf_kfsched_pkg::*;
#(
    parameter int unsigned ENTRIES = 43,
    parameter int unsigned ENTRY_W = 6,
    parameter bit HIT_DROP_REFIT = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Lane chosen for a commit in the next cycle, then the candidate stored at first_free
    input  logic                      choose_valid,
    input  kfs_commit_t               commit,
    output logic        [ENTRY_W-1:0] first_free,

    // Next operation of the lane
    input  logic                           pick_enable,
    input  logic                           retire_credit,
    output logic                           grant_valid,
    output logic                           grant_retire,
    output logic                           grant_refit,
    output logic [  ENTRY_W-1:0]           grant_entry,
    output logic                           grant_seed,
    output logic [   LayerW-1:0]           grant_layer,
    output logic [BinCountW-1:0]           grant_hits,
    output logic [    KeptW-1:0]           grant_kept,
    output logic [  KeptMax-1:0][LocW-1:0] grant_locs,
    output logic [    SlotW-1:0]           grant_slot,
    output logic [  CandIdW-1:0]           grant_cand,
    output logic [     ColW-1:0]           grant_col,
    output logic [     RowW-1:0]           grant_row,
    output logic                           grant_bank,

    // Layer finished, with the new kept list
    input logic                         advance_valid,
    input logic [ENTRY_W-1:0]           advance_entry,
    input logic [  KeptW-1:0]           advance_kept,
    input logic [KeptMax-1:0][LocW-1:0] advance_locs,

    // Track taken from the lane
    input logic               leave_valid,
    input logic [ENTRY_W-1:0] leave_entry,

    // Refit decision for an entry whose track has left
    input logic                             decide_valid,
    input logic [  ENTRY_W-1:0]             decide_entry,
    input logic                             decide_refit,
    input logic [    StepW-1:0]             decide_steps,
    input logic [NumLayers-1:0][LayerW-1:0] decide_layers,

    output kfs_status_e [ENTRIES-1:0] status,
    output logic                      busy
);

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [CandIdW-1:0] cand;
    logic [ColW-1:0] col;
    logic [RowW-1:0] row;
    logic bank;
    logic seed;
    logic [StepW-1:0] steps;
    logic [NumLayers-1:0][LayerW-1:0] layers;
    logic [NumLayers-1:0][BinCountW-1:0] hits;
    logic [KeptW-1:0] kept;
    logic [KeptMax-1:0][LocW-1:0] locs;
    logic refit;
  } entry_t;

  kfs_status_e [ENTRIES-1:0] status_q;
  entry_t [ENTRIES-1:0] entry_q;
  logic [ENTRIES-1:0] refit_q;
  logic refit_start;
  logic release_valid;

  // Age order: older_q[i][j] (i < j) is set when entry i was admitted before entry j
  logic [ENTRIES-1:0][ENTRIES-1:0] older_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] older;

  // Issue order: ahead[j][i] is set when entry j issues before entry i
  logic [ENTRIES-1:0][ENTRIES-1:0] ahead;
  logic [ENTRIES-1:0][PassW-1:0] passes_q;
  logic [ENTRIES-1:0] passed;

  logic [ENTRIES-1:0] ready_mask;
  logic [ENTRIES-1:0] done_mask;
  logic [ENTRIES-1:0] ready_first;
  logic [ENTRIES-1:0] ready_oldest;
  logic [ENTRIES-1:0] done_oldest;
  logic [ENTRIES-1:0] grant;
  logic [ENTRIES-1:0] free_mask;
  logic [ENTRIES-1:0] lowest_free;
  logic [ENTRY_W-1:0] lowest_free_entry;
  logic [ENTRIES-1:0] commit_sel_q;
  logic [ENTRY_W-1:0] first_free_q;
  entry_t granted;

  // Read the age order of any pair from the stored half
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      for (int unsigned j = 0; j < ENTRIES; j++) begin
        if (i < j) older[i][j] = older_q[i][j];
        else if (i > j) older[i][j] = !older_q[j][i];
        else older[i][j] = 1'b0;
      end
    end
  end

  // Let a first fit pass an older one of the same or a neighbouring event when it has more layer steps left, and
  // order every other pair by age. The last candidates of an event have the longest chains, and in age order
  // they wait at every step behind the earlier candidates and the tail of the previous event. An entry can be
  // passed PassMax times, because passing without a limit delays the release of entries under overload.
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      for (int unsigned j = 0; j < ENTRIES; j++) begin
        logic [SlotW-1:0] apart;
        logic near;
        apart = entry_q[i].slot - entry_q[j].slot;
        near  = (i != j) && !refit_q[i] && !refit_q[j] && ((apart == '0) || (apart == SlotW'(1)) || (apart == '1));
        if (near && older[i][j]) begin
          ahead[j][i] = (entry_q[j].steps > entry_q[i].steps) && (passes_q[i] != PassW'(PassMax));
        end else if (near) begin
          ahead[j][i] = !((entry_q[i].steps > entry_q[j].steps) && (passes_q[j] != PassW'(PassMax)));
        end else begin
          ahead[j][i] = older[j][i];
        end
      end
    end
  end

  // First waiting entry of each kind
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      ready_mask[i] = (status_q[i] == EntryReady);
      done_mask[i]  = (status_q[i] == EntryDone);
    end
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      logic ready_ahead;
      logic ready_older;
      logic done_ahead;
      ready_ahead = 1'b0;
      ready_older = 1'b0;
      done_ahead  = 1'b0;
      for (int unsigned j = 0; j < ENTRIES; j++) begin
        ready_ahead = ready_ahead || (ready_mask[j] && ahead[j][i]);
        ready_older = ready_older || (ready_mask[j] && older[j][i]);
        done_ahead  = done_ahead || (done_mask[j] && older[j][i]);
      end
      ready_first[i]  = ready_mask[i] && !ready_ahead;
      ready_oldest[i] = ready_mask[i] && !ready_older;
      done_oldest[i]  = done_mask[i] && !done_ahead;
    end
  end

  // Retire ahead of issue so that entries come free quickly
  always_comb begin
    grant_valid = 1'b0;
    grant_retire = 1'b0;
    grant = '0;
    if (pick_enable) begin
      if (retire_credit && (|done_mask)) begin
        grant_valid = 1'b1;
        grant_retire = 1'b1;
        grant = done_oldest;
      end else if (|ready_mask) begin
        // Fall back to age order when the pairwise orders of the waiting entries form a cycle
        grant_valid = 1'b1;
        grant = (|ready_first) ? ready_first : ready_oldest;
      end
    end
  end

  // Count the bursts of younger entries granted while an entry waits
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      logic younger;
      younger = 1'b0;
      for (int unsigned j = 0; j < ENTRIES; j++) begin
        younger = younger || (grant[j] && older[i][j]);
      end
      passed[i] = ready_mask[i] && !grant_retire && younger;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passes_q <= '0;
    end else begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (commit_sel_q[i]) passes_q[i] <= '0;
        else if (passed[i] && (passes_q[i] != PassW'(PassMax))) passes_q[i] <= passes_q[i] + PassW'(1);
      end
    end
  end

  // Select the granted entry
  always_comb begin
    granted = '0;
    grant_entry = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (grant[i]) begin
        granted = granted | entry_q[i];
        grant_entry = grant_entry | ENTRY_W'(i);
      end
    end
  end

  assign grant_refit = granted.refit;
  assign grant_seed = granted.seed;
  assign grant_layer = granted.layers[0];
  assign grant_hits = granted.hits[0];
  assign grant_kept = granted.kept;
  assign grant_locs = granted.locs;
  assign grant_slot = granted.slot;
  assign grant_cand = granted.cand;
  assign grant_col = granted.col;
  assign grant_row = granted.row;
  assign grant_bank = granted.bank;

  // Without the refit an entry is freed as its track leaves, with it the entry waits for its decision
  assign refit_start = HIT_DROP_REFIT && decide_valid && decide_refit;
  assign release_valid = HIT_DROP_REFIT && decide_valid && !decide_refit;

  // Status of each entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= {ENTRIES{EntryFree}};
    end else begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (commit_sel_q[i]) begin
          status_q[i] <= (commit.steps == '0) ? EntryDone : EntryReady;
        end else if (grant[i]) begin
          status_q[i] <= grant_retire ? EntryRetire : EntryBusy;
        end else if (advance_valid && (advance_entry == ENTRY_W'(i))) begin
          status_q[i] <= (entry_q[i].steps == StepW'(1)) ? EntryDone : EntryReady;
        end else if (leave_valid && (leave_entry == ENTRY_W'(i))) begin
          status_q[i] <= HIT_DROP_REFIT ? EntryWait : EntryFree;
        end else if (refit_start && (decide_entry == ENTRY_W'(i))) begin
          status_q[i] <= (decide_steps == '0) ? EntryDone : EntryReady;
        end else if (release_valid && (decide_entry == ENTRY_W'(i))) begin
          status_q[i] <= EntryFree;
        end
      end
    end
  end

  // Refit flags, cleared when the entry takes a new candidate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refit_q <= '0;
    end else begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (commit_sel_q[i]) refit_q[i] <= 1'b0;
        else if (refit_start && (decide_entry == ENTRY_W'(i))) refit_q[i] <= 1'b1;
      end
    end
  end

  // Candidate data and layer progress
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (commit_sel_q[i]) begin
        entry_q[i].slot <= commit.slot;
        entry_q[i].cand <= commit.cand;
        entry_q[i].col <= commit.col;
        entry_q[i].row <= commit.row;
        entry_q[i].bank <= commit.bank;
        entry_q[i].seed <= 1'b1;
        entry_q[i].steps <= commit.steps;
        entry_q[i].layers <= commit.layers;
        entry_q[i].hits <= commit.hits;
        entry_q[i].kept <= KeptW'(1);
        entry_q[i].locs <= '0;
        entry_q[i].refit <= 1'b0;
      end else if (refit_start && (decide_entry == ENTRY_W'(i))) begin
        // Restart from the seed with the best record of the first fit kept at locs[0] for its hit numbers
        entry_q[i].seed   <= 1'b1;
        entry_q[i].steps  <= decide_steps;
        entry_q[i].layers <= decide_layers;
        entry_q[i].hits   <= {NumLayers{BinCountW'(1)}};
        entry_q[i].kept   <= KeptW'(1);
        entry_q[i].refit  <= 1'b1;
      end else if (advance_valid && (advance_entry == ENTRY_W'(i))) begin
        entry_q[i].seed   <= 1'b0;
        entry_q[i].steps  <= entry_q[i].steps - StepW'(1);
        entry_q[i].layers <= entry_q[i].layers >> LayerW;
        entry_q[i].hits   <= entry_q[i].hits >> BinCountW;
        entry_q[i].kept   <= advance_kept;
        entry_q[i].locs   <= advance_locs;
      end
    end
  end

  // Admission order. A new entry is younger than every held entry. An entry that starts its refit is placed
  // behind the entries already refitting and ahead of all others, so the pick serves refits first without a
  // separate priority level.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        for (int unsigned j = i + 1; j < ENTRIES; j++) begin
          if (commit_sel_q[j]) older_q[i][j] <= 1'b1;
          else if (commit_sel_q[i]) older_q[i][j] <= 1'b0;
          else if (refit_start && (decide_entry == ENTRY_W'(i))) older_q[i][j] <= !refit_q[j];
          else if (refit_start && (decide_entry == ENTRY_W'(j))) older_q[i][j] <= refit_q[i];
        end
      end
    end
  end

  // Lowest free entry, leaving out the entry taken by a commit in this cycle
  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      free_mask[i] = (status_q[i] == EntryFree) && !commit_sel_q[i];
      lowest_free[i] = free_mask[i] && !taken;
      taken = taken || free_mask[i];
    end
    lowest_free_entry = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (lowest_free[i]) lowest_free_entry = lowest_free_entry | ENTRY_W'(i);
    end
  end

  // Register the entry of the next commit as one enable per entry, so that the commit does not go through a
  // decoder into the whole table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_sel_q <= '0;
      first_free_q <= '0;
    end else begin
      commit_sel_q <= choose_valid ? lowest_free : '0;
      first_free_q <= lowest_free_entry;
    end
  end

  assign first_free = first_free_q;
  assign status = status_q;

  always_comb begin
    busy = 1'b0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (status_q[i] != EntryFree) busy = 1'b1;
    end
  end

endmodule
