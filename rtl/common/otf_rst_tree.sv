// Reset distribution with reset-done

module otf_rst_tree #(
    parameter int unsigned NumLeaves = 4
) (
    input  logic                 clk,
    input  logic                 rst_n_in,
    output logic [NumLeaves-1:0] rst_n_leaf,
    output logic                 done
);

  logic rst_n_q;

  // Register the pin on entry
  always_ff @(posedge clk) begin
    rst_n_q <= rst_n_in;
  end

  // One flop per leaf to split the fanout
  always_ff @(posedge clk) begin
    rst_n_leaf <= {NumLeaves{rst_n_q}};
  end

  // Done follows the last leaf
  always_ff @(posedge clk) begin
    done <= rst_n_in && rst_n_q && (&rst_n_leaf);
  end

endmodule
