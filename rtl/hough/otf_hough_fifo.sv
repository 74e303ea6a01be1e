// Hough lane input FIFO

module otf_hough_fifo #(
    parameter  int unsigned Depth  = 128,
    parameter  int unsigned Width  = 60,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 3)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wr_en,
    input  logic [ Width-1:0] wr_data,
    output logic              out_valid,
    output logic [ Width-1:0] out_data,
    input  logic              pop,
    output logic [CountW-1:0] count,
    output logic              empty
);

  localparam int unsigned SkidDepth = 2;

  // Pointers into the RAM
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW:0] ram_count_q;
  logic read_pending_q;
  logic [1:0] skid_count_q;
  logic [1:0] skid_kept;
  logic [Width-1:0] skid_q[SkidDepth];
  logic [Width-1:0] ram_rdata;
  logic issue;

  // Keep two entries ready so that a pop every cycle never waits for the RAM
  assign skid_kept = skid_count_q - 2'(pop);
  assign issue = (ram_count_q != '0) && ({1'b0, skid_kept} + {2'b0, read_pending_q} < 3'(SkidDepth));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
      skid_count_q <= '0;
    end else begin
      if (wr_en) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + (PtrW + 1)'(wr_en) - (PtrW + 1)'(issue);
      read_pending_q <= issue;
      skid_count_q <= skid_kept + 2'(read_pending_q);
    end
  end

  otf_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk  (clk),
      .we   (wr_en),
      .waddr(wr_ptr_q),
      .wdata(wr_data),
      .re   (issue),
      .raddr(rd_ptr_q),
      .rdata(ram_rdata)
  );

  // Output skid buffer
  always_ff @(posedge clk) begin
    if (pop) begin
      skid_q[0] <= skid_q[1];
    end
    if (read_pending_q) begin
      skid_q[skid_kept[0]] <= ram_rdata;
    end
  end

  assign out_valid = (skid_count_q != '0);
  assign out_data = skid_q[0];
  assign count = CountW'(ram_count_q) + CountW'(read_pending_q) + CountW'(skid_count_q);
  assign empty = (ram_count_q == '0) && !read_pending_q && (skid_count_q == '0);

endmodule
