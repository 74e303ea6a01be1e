// Best-four list of the burst being returned

module otf_kfsched_best4
  import otf_pkg::*;
  import otf_kfsched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Child in issue order, first child of a burst restarts the list
    input logic                  child_valid,
    input logic                  child_first,
    input logic [Chi2TotalW-1:0] child_total,

    // Placement of the child, valid in the same cycle
    output logic            keep,
    output logic [LocW-1:0] keep_loc,

    // List after this child
    output logic [  KeptW-1:0]           kept_next,
    output logic [KeptMax-1:0][LocW-1:0] locs_next
);

  logic [KeptMax-1:0] valid_q;
  logic [KeptMax-1:0][Chi2TotalW-1:0] total_q;
  logic [KeptMax-1:0][LocW-1:0] loc_q;

  logic [KeptMax-1:0] valid_in;
  logic [KeptMax-1:0] ahead;
  logic [KeptW-1:0] count;
  logic [KeptW-1:0] position;
  logic [KeptMax-1:0] valid_new;
  logic [KeptMax-1:0][Chi2TotalW-1:0] total_new;
  logic [KeptMax-1:0][LocW-1:0] loc_new;
  logic [KeptMax-1:0] valid_shift;
  logic [KeptMax-1:0][Chi2TotalW-1:0] total_shift;
  logic [KeptMax-1:0][LocW-1:0] loc_shift;

  // Earlier children with an equal or lower total stay ahead
  always_comb begin
    valid_in = child_first ? '0 : valid_q;
    count = '0;
    position = '0;
    for (int unsigned i = 0; i < KeptMax; i++) begin
      ahead[i] = valid_in[i] && (total_q[i] <= child_total);
      count = count + KeptW'(valid_in[i]);
      position = position + KeptW'(ahead[i]);
    end
  end

  // Take the next location while the list fills, then the location of the evicted last entry
  always_comb begin
    if (count < KeptW'(KeptMax)) begin
      keep = child_valid;
      keep_loc = LocW'(count);
    end else begin
      keep = child_valid && (position < KeptW'(KeptMax));
      keep_loc = loc_q[KeptMax-1];
    end
  end

  // Insert at the child's position
  assign valid_shift = {valid_in[KeptMax-2:0], 1'b0};
  assign total_shift = {total_q[KeptMax-2:0], Chi2TotalW'(0)};
  assign loc_shift   = {loc_q[KeptMax-2:0], LocW'(0)};

  always_comb begin
    for (int unsigned i = 0; i < KeptMax; i++) begin
      if (KeptW'(i) < position) begin
        valid_new[i] = valid_in[i];
        total_new[i] = total_q[i];
        loc_new[i]   = loc_q[i];
      end else if (KeptW'(i) == position) begin
        valid_new[i] = 1'b1;
        total_new[i] = child_total;
        loc_new[i]   = keep_loc;
      end else begin
        valid_new[i] = valid_shift[i];
        total_new[i] = total_shift[i];
        loc_new[i]   = loc_shift[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (keep) begin
      valid_q <= valid_new;
    end else if (child_valid && child_first) begin
      valid_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (keep) begin
      total_q <= total_new;
      loc_q   <= loc_new;
    end
  end

  assign kept_next = keep ? ((count < KeptW'(KeptMax)) ? count + KeptW'(1) : count) : count;
  assign locs_next = keep ? loc_new : loc_q;

endmodule
