// Ingress majority tag vote

module otf_ingress_vote
  import otf_pkg::*;
  import otf_ingress_pkg::*;
#(
    parameter int unsigned NUM_LINKS = 12
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic [NUM_LINKS-1:0]           in_parked,
    input  logic [NUM_LINKS-1:0]           in_ok,
    input  logic [NUM_LINKS-1:0][TagW-1:0] in_tag,
    input  logic [NUM_LINKS-1:0]           in_loss,
    input  logic [     TagW-1:0]           in_expect,
    output logic                           out_valid,
    output logic [     TagW-1:0]           out_tag,
    output logic [NUM_LINKS-1:0]           out_consume,
    output logic [NUM_LINKS-1:0]           out_older,
    output logic [NUM_LINKS-1:0]           out_malformed,
    output logic                           out_mismatch,
    output logic                           out_jump,
    output logic                           out_loss
);

  localparam int unsigned Stages = 6;
  localparam int unsigned CountW = $clog2(NUM_LINKS + 1);
  localparam int unsigned GroupSize = 4;
  localparam int unsigned NumGroups = (NUM_LINKS + GroupSize - 1) / GroupSize;
  localparam int unsigned KeyW = CountW + 1;

  // Snapshot carried along the stages
  typedef struct packed {
    logic [NUM_LINKS-1:0] parked;
    logic [NUM_LINKS-1:0] ok;
    logic [NUM_LINKS-1:0][TagW-1:0] tag;
    logic [NUM_LINKS-1:0] loss;
    logic [TagW-1:0] expect_tag;
  } snap_t;

  logic [Stages-1:0] valid_q;
  snap_t snap_q[Stages-1];

  logic [NUM_LINKS-1:0] voter;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] same_q;
  logic [NUM_LINKS-1:0] is_expect_q;
  logic [NUM_LINKS-1:0][CountW-1:0] votes_q;
  logic [NUM_LINKS-1:0] votes_expect_q;
  logic [NumGroups-1:0][KeyW-1:0] group_key_q;
  logic [NumGroups-1:0][TagW-1:0] group_tag_q;
  logic [TagW-1:0] major_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    snap_q[0] <= '{
        parked: in_parked,
        ok: in_ok,
        tag: in_tag,
        loss: in_loss,
        expect_tag: in_expect
    };
    for (int unsigned s = 1; s < Stages - 1; s++) begin
      snap_q[s] <= snap_q[s-1];
    end
  end

  assign voter = snap_q[0].parked & snap_q[0].ok;

  // Compare every pair of voters
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_LINKS; i++) begin
      for (int unsigned j = 0; j < NUM_LINKS; j++) begin
        same_q[i][j] <= voter[i] && voter[j] && (snap_q[0].tag[i] == snap_q[0].tag[j]);
      end
      is_expect_q[i] <= voter[i] && (snap_q[0].tag[i] == snap_q[0].expect_tag);
    end
  end

  // Count the voters sharing each tag
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_LINKS; i++) begin
      votes_q[i] <= CountW'($countones(same_q[i]));
      votes_expect_q[i] <= is_expect_q[i];
    end
  end

  // Pick the best of each group, the lower link winning a tie
  always_ff @(posedge clk) begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      logic [KeyW-1:0] best_key;
      logic [TagW-1:0] best_tag;
      best_key = '0;
      best_tag = '0;
      for (int unsigned k = 0; k < GroupSize; k++) begin
        if (g * GroupSize + k < NUM_LINKS) begin
          if ({votes_q[g*GroupSize+k], votes_expect_q[g*GroupSize+k]} > best_key) begin
            best_key = {votes_q[g*GroupSize+k], votes_expect_q[g*GroupSize+k]};
            best_tag = snap_q[2].tag[g*GroupSize+k];
          end
        end
      end
      group_key_q[g] <= best_key;
      group_tag_q[g] <= best_tag;
    end
  end

  // Pick the best group, or the expected tag with no voter
  always_ff @(posedge clk) begin
    logic [KeyW-1:0] best_key;
    logic [TagW-1:0] best_tag;
    best_key = '0;
    best_tag = snap_q[3].expect_tag;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (group_key_q[g] > best_key) begin
        best_key = group_key_q[g];
        best_tag = group_tag_q[g];
      end
    end
    major_q <= best_tag;
  end

  // Sort every parked link against the event tag
  always_ff @(posedge clk) begin
    logic [NUM_LINKS-1:0] match;
    logic [NUM_LINKS-1:0] older;
    logic [NUM_LINKS-1:0] malformed;
    for (int unsigned i = 0; i < NUM_LINKS; i++) begin
      match[i] = snap_q[4].parked[i] && snap_q[4].ok[i] && (snap_q[4].tag[i] == major_q);
      older[i] = snap_q[4].parked[i] && snap_q[4].ok[i] && tag_older(snap_q[4].tag[i], major_q);
      malformed[i] = snap_q[4].parked[i] && !snap_q[4].ok[i];
    end
    out_tag <= major_q;
    out_consume <= match | older | malformed;
    out_older <= older;
    out_malformed <= malformed;
    out_mismatch <= |(snap_q[4].parked & snap_q[4].ok & ~match);
    out_jump <= (major_q != snap_q[4].expect_tag);
    out_loss <= |((match | older | malformed) & snap_q[4].loss);
  end

  assign out_valid = valid_q[Stages-1];

endmodule
