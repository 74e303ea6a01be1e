// APB registers, banks and table access

module otf_cfg #(
    parameter bit          FIT_D0         = 1'b0,
    parameter bit          HIT_DROP_REFIT = 1'b0,
    parameter int unsigned NUM_COLS       = 32,
    parameter int unsigned NUM_WORKERS    = 6
) (
    input  logic                    clk,
    input  logic                    presetn,
    input  logic                    rst_n,
    input  logic                    apb_rst_done,
    input  logic                    dp_rst_done,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic             [15:0] paddr,
    input  logic             [31:0] pwdata,
    input  logic             [ 3:0] pstrb,
    input  logic             [ 2:0] pprot,
    output logic                    pready,
    output logic             [31:0] prdata,
    output logic                    pslverr,
           otf_cfg_if.cfg           cfg,
           otf_geotab_if.cfg        geotab
);
  import otf_pkg::*;
  import otf_cfg_pkg::*;

  localparam int unsigned GeoWords = GeomEntryW / 32;
  localparam logic [7:0] CmdWrite = 8'd1;
  localparam logic [7:0] CmdRead = 8'd2;
  localparam logic [LayerW-1:0] NoLayer = '1;

  typedef enum logic [1:0] {
    ApbIdle,
    ApbAccess,
    ApbGeoWait,
    ApbDone
  } apb_state_e;

  apb_state_e state_q;
  addr_dec_t dec;
  addr_dec_t dec_q;
  logic setup;
  logic decode_err;
  logic decode_err_q;
  logic write_q;
  logic busy_err;
  logic access_err;
  logic access_write;
  logic geo_read;
  logic err_q;
  logic [31:0] local_rdata;
  logic [31:0] shadow_rdata;
  logic [31:0] counter_rdata;

  // Registers of the APB domain
  logic enable_q;
  logic [GeomBlocks-1:0][LayerW-1:0] blk_layer_q;
  logic [ModuleW-1:0] geo_addr_q;
  logic [GeoWords-1:0][31:0] geo_data_q;
  logic geo_req_q;
  logic geo_we_q;
  logic commit;
  logic clear;
  logic commit_pending;
  logic active_bank;
  logic dp_idle;
  logic [31:0] status;
  logic [31:0] build;
  logic [NumLinks-1:0] late_links_q;

  // The protection attributes carry no meaning for this block
  logic unused_pprot;
  assign unused_pprot = ^pprot;

  // Decode the address in the setup cycle, read in the access cycle
  // A transfer held in its access phase through presetn is taken as a new one
  assign setup = (state_q == ApbIdle) && psel && apb_rst_done;
  assign dec = decode(paddr);

  always_comb begin
    decode_err = 1'b0;
    unique case (dec.kind)
      AddrNone: decode_err = 1'b1;
      AddrId, AddrStatus, AddrBuild, AddrCounter: decode_err = pwrite;
      AddrGeoCmd:
      decode_err = !pwrite || (pstrb[0] && (pwdata[7:0] != CmdWrite) && (pwdata[7:0] != CmdRead));
      default: decode_err = 1'b0;
    endcase
  end

  // Qualify idle with reset-done
  // The leaves reset the units two edges after the pin is sampled low, so until then their idle flags still
  // show the state from before the reset.
  assign dp_idle = cfg.dp_idle && dp_rst_done;

  assign status = {
    4'b0,
    late_links_q,
    11'b0,
    !dp_rst_done,
    dp_idle,
    active_bank,
    commit_pending,
    enable_q && dp_rst_done
  };

  assign build = {8'b0, 8'(NUM_WORKERS), 8'(NUM_COLS), 6'b0, HIT_DROP_REFIT, FIT_D0};

  always_ff @(posedge clk) begin
    if (setup) begin
      dec_q <= dec;
      decode_err_q <= decode_err;
      write_q <= pwrite;
    end
  end

  // Registers of this module, read in the access cycle
  always_comb begin
    unique case (dec_q.kind)
      AddrId: local_rdata = IdValue;
      AddrCtrl: local_rdata = 32'(enable_q);
      AddrStatus: local_rdata = status;
      AddrBuild: local_rdata = build;
      AddrBlockLayer: local_rdata = 32'(blk_layer_q[dec_q.index[GeomBlockW-1:0]]);
      AddrGeoAddr: local_rdata = 32'(geo_addr_q);
      AddrGeoData: local_rdata = geo_data_q[dec_q.index[1:0]];
      default: local_rdata = '0;
    endcase
  end

  // Table writes need a disabled, idle data path out of reset
  assign busy_err = write_q && ((dec_q.kind == AddrGeoCmd) || (dec_q.kind == AddrBlockLayer)) &&
      (enable_q || !dp_idle);
  assign access_err = decode_err_q || busy_err;
  assign access_write = (state_q == ApbAccess) && write_q && !access_err;
  assign geo_read = access_write && (dec_q.kind == AddrGeoCmd) && pstrb[0] && (pwdata[7:0] == CmdRead);

  // Transfer sequence
  always_ff @(posedge clk) begin
    if (!presetn) begin
      state_q <= ApbIdle;
      err_q   <= 1'b0;
    end else begin
      unique case (state_q)
        ApbIdle: begin
          if (setup) state_q <= ApbAccess;
        end
        ApbAccess: begin
          err_q   <= access_err;
          state_q <= geo_read ? ApbGeoWait : ApbDone;
        end
        ApbGeoWait: begin
          if (!dp_rst_done) begin
            err_q   <= 1'b1;
            state_q <= ApbDone;
          end else if (geotab.rvalid) begin
            state_q <= ApbDone;
          end
        end
        ApbDone: state_q <= ApbIdle;
        default: state_q <= ApbIdle;
      endcase
    end
  end

  // Read data for the response
  always_ff @(posedge clk) begin
    if (state_q == ApbAccess) begin
      if (write_q || access_err) begin
        prdata <= '0;
      end else begin
        unique case (dec_q.kind)
          AddrShadow: prdata <= shadow_rdata;
          AddrCounter: prdata <= counter_rdata;
          default: prdata <= local_rdata;
        endcase
      end
    end
  end

  assign pready  = (state_q == ApbDone) && apb_rst_done;
  assign pslverr = pready && err_q;

  // Control register
  assign commit  = access_write && (dec_q.kind == AddrCtrl) && pstrb[0] && pwdata[1];
  assign clear   = access_write && (dec_q.kind == AddrCtrl) && pstrb[0] && pwdata[2];

  always_ff @(posedge clk) begin
    if (!presetn) begin
      enable_q <= 1'b0;
    end else if (access_write && (dec_q.kind == AddrCtrl) && pstrb[0]) begin
      enable_q <= pwdata[0];
    end
  end

  // Late links of the latest timed-out event
  always_ff @(posedge clk) begin
    if (!presetn) begin
      late_links_q <= '0;
    end else if (cfg.late_valid && (|cfg.late_links)) begin
      late_links_q <= cfg.late_links;
    end
  end

  // Block owners follow the geometry table and are reset at power-on only
  always_ff @(posedge clk) begin
    if (!presetn && !rst_n) begin
      blk_layer_q <= {GeomBlocks{NoLayer}};
    end else if (access_write && (dec_q.kind == AddrBlockLayer) && pstrb[0]) begin
      blk_layer_q[dec_q.index[GeomBlockW-1:0]] <= pwdata[LayerW-1:0];
    end
  end

  // Geometry table staging registers
  always_ff @(posedge clk) begin
    if (!presetn) begin
      geo_addr_q <= '0;
      geo_data_q <= '0;
    end else if (state_q == ApbGeoWait && geotab.rvalid && dp_rst_done) begin
      geo_data_q <= geotab.rdata;
    end else if (access_write && (dec_q.kind == AddrGeoAddr)) begin
      geo_addr_q <= ModuleW'(merge_bytes(32'(geo_addr_q), pwdata, pstrb));
    end else if (access_write && (dec_q.kind == AddrGeoData)) begin
      geo_data_q[dec_q.index[1:0]] <= merge_bytes(geo_data_q[dec_q.index[1:0]], pwdata, pstrb);
    end
  end

  // Geometry table command
  always_ff @(posedge clk) begin
    if (!presetn) begin
      geo_req_q <= 1'b0;
      geo_we_q  <= 1'b0;
    end else begin
      geo_req_q <= access_write && (dec_q.kind == AddrGeoCmd) && pstrb[0];
      geo_we_q  <= (pwdata[7:0] == CmdWrite);
    end
  end

  assign geotab.req = geo_req_q;
  assign geotab.we = geo_we_q;
  assign geotab.addr = geo_addr_q;
  assign geotab.wdata = geo_data_q;

  // Shadows and banks
  otf_cfg_bank u_bank (
      .clk            (clk),
      .presetn        (presetn),
      .rst_n          (rst_n),
      .sel_shadow     (dec_q.shadow),
      .sel_index      (dec_q.index),
      .rdata          (shadow_rdata),
      .write          (access_write && (dec_q.kind == AddrShadow)),
      .wdata          (pwdata),
      .wstrb          (pstrb),
      .commit         (commit),
      .event_in       (cfg.stat.event_in),
      .event_in_bank  (cfg.stat.event_in_bank),
      .event_out      (cfg.stat.event_out),
      .event_out_bank (cfg.stat.event_out_bank),
      .event_drop     (cfg.stat.event_drop),
      .event_drop_bank(cfg.stat.event_drop_bank),
      .bank           (cfg.bank),
      .active_bank    (active_bank),
      .commit_pending (commit_pending)
  );

  // Counters
  otf_cfg_counters u_counters (
      .clk      (clk),
      .presetn  (presetn),
      .stat     (cfg.stat),
      .clear    (clear),
      .sel_index(dec_q.index[CounterIdW-1:0]),
      .rdata    (counter_rdata)
  );

  assign cfg.enable = enable_q;
  assign cfg.active_bank = active_bank;
  assign cfg.blk_layer = blk_layer_q;

endmodule
