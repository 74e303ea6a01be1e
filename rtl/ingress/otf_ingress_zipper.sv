// Ingress zipper merge of one layer

module otf_ingress_zipper
  import otf_ingress_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       ev_open,
    input  logic       a_avail,
    input  logic       a_done,
    input  stage_hit_t a_hit,
    input  logic       b_avail,
    input  logic       b_done,
    input  stage_hit_t b_hit,
    output logic       take_a,
    output logic       take_b,
    output logic       stage_valid,
    output stage_hit_t stage_hit,
    input  logic       stage_pop
);

  localparam int unsigned StageDepth = 2;

  logic turn_b;
  logic space;
  logic push;
  stage_hit_t push_hit;
  stage_hit_t [StageDepth-1:0] stage_q;
  logic [1:0] stage_count;

  // Take the link whose turn it is, or the other once it is done
  assign space = (stage_count < 2'(StageDepth));
  assign take_a = ev_open && space && a_avail && (!turn_b || b_done);
  assign take_b = ev_open && space && b_avail && (turn_b || a_done);
  assign push = take_a || take_b;
  assign push_hit = take_a ? a_hit : b_hit;

  // Start every event with the even link
  always_ff @(posedge clk) begin
    if (!rst_n || !ev_open) begin
      turn_b <= 1'b0;
    end else if (take_a) begin
      turn_b <= 1'b1;
    end else if (take_b) begin
      turn_b <= 1'b0;
    end
  end

  // Stage toward the allocator
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_count <= '0;
    end else begin
      stage_count <= stage_count + 2'(push) - 2'(stage_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_pop) begin
      stage_q[0] <= (push && (stage_count == 2'd1)) ? push_hit : stage_q[1];
    end else if (push && (stage_count == 2'd0)) begin
      stage_q[0] <= push_hit;
    end
    if (push && (stage_count == 2'd1) && !stage_pop) begin
      stage_q[1] <= push_hit;
    end
  end

  assign stage_valid = (stage_count != '0);
  assign stage_hit   = stage_q[0];

endmodule
