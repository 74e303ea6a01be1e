// Hit coordinate store

module otf_hitstore (
    input logic                 clk,
    input logic                 rst_n,
          otf_geom_if.hitstore  geo,
          otf_hs_rd_if.hitstore hs
);
  import otf_pkg::*;

  localparam int unsigned NumBuffers = 2;
  localparam int unsigned BankSelW = $clog2(NumHsBanks);

  // Write requests steered to banks
  logic [NumHsBanks-1:0] wr_en_q;
  logic [NumHsBanks-1:0][HsAddrW-1:0] wr_addr_q;
  logic [NumHsBanks-1:0][HsWordW-1:0] wr_data_q;
  logic wr_buf_q;

  // Read requests
  logic [NumHsBanks-1:0] rd_en_q;
  logic [NumHsBanks-1:0][HsAddrW-1:0] rd_addr_q;
  logic rd_buf_q;
  logic rd_buf_qq;

  logic [NumBuffers-1:0][NumHsBanks-1:0][HsWordW-1:0] bank_rdata;

  // Match each lane's index to its bank
  logic [NumHsBanks-1:0][NumLayers-1:0] lane_to_bank;

  always_comb begin
    for (int unsigned bank = 0; bank < NumHsBanks; bank++) begin
      for (int unsigned lane = 0; lane < NumLayers; lane++) begin
        lane_to_bank[bank][lane] = geo.valid[lane] && (geo.idx[lane][BankSelW-1:0] == BankSelW'(bank));
      end
    end
  end

  // Steer each lane's write to its bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumHsBanks; bank++) wr_en_q[bank] <= |lane_to_bank[bank];
    end
  end

  always_ff @(posedge clk) begin
    wr_buf_q <= geo.hbuf;
    for (int unsigned bank = 0; bank < NumHsBanks; bank++) begin
      for (int unsigned lane = 0; lane < NumLayers; lane++) begin
        if (lane_to_bank[bank][lane]) begin
          wr_addr_q[bank] <= geo.idx[lane][HitIdxW-1:BankSelW];
          wr_data_q[bank] <= HsWordW'(geo.pos[lane]);
        end
      end
    end
  end

  // Register the read requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_en_q <= '0;
    end else begin
      rd_en_q <= hs.en;
    end
  end

  always_ff @(posedge clk) begin
    rd_addr_q <= hs.addr;
    rd_buf_q  <= hs.hbuf;
    rd_buf_qq <= rd_buf_q;
  end

  // Banks of both buffers
  for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < NumHsBanks; bank++) begin : g_bank
      logic write;
      logic read;

      assign write = wr_en_q[bank] && (wr_buf_q == 1'(buffer));
      assign read  = rd_en_q[bank] && (rd_buf_q == 1'(buffer));

      otf_ram_sp #(
          .Depth(HsBankDepth),
          .Width(HsWordW)
      ) u_bank (
          .clk  (clk),
          .ce   (write || read),
          .we   (write),
          .addr (write ? wr_addr_q[bank] : rd_addr_q[bank]),
          .wdata(wr_data_q[bank]),
          .rdata(bank_rdata[buffer][bank])
      );
    end
  end

  // Return the readout buffer's words
  assign hs.data = bank_rdata[rd_buf_qq];

endmodule
