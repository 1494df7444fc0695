module drn_top_gate
  import drn_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [         0:0]      in_valid,
    input  logic [         0:0][3:0] in_i,
    input  logic [         0:0][3:0] in_q,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [        15:0]      paddr,
    input  logic [        31:0]      pwdata,
    input  logic [         3:0]      pstrb,
    input  logic [         2:0]      pprot,
    output logic                     pready,
    output logic [        31:0]      prdata,
    output logic                     pslverr,
    output logic [AXI_ID_W-1:0]      awid,
    output logic [        39:0]      awaddr,
    output logic [         7:0]      awlen,
    output logic [         2:0]      awsize,
    output logic [         1:0]      awburst,
    output logic                     awlock,
    output logic [         3:0]      awcache,
    output logic [         2:0]      awprot,
    output logic                     awvalid,
    input  logic                     awready,
    output logic [        63:0]      wdata,
    output logic [         7:0]      wstrb,
    output logic                     wlast,
    output logic                     wvalid,
    input  logic                     wready,
    input  logic [AXI_ID_W-1:0]      bid,
    input  logic [         1:0]      bresp,
    input  logic                     bvalid,
    output logic                     bready,
    input  logic                     event_in,
    output logic                     pps_out,
    output logic                     irq
);

  // fewest engines, channels and lanes the configuration allows, so that the
  // synthesized netlist can be simulated
  localparam drn_cfg_t GateCfg = '{
      num_inputs: 1,
      num_engines: 1,
      num_channels: 10,
      num_lanes: 64,
      axi_addr_width: 40
  };

  drn_top #(
      .Cfg(GateCfg)
  ) u_top (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_i    (in_i),
      .in_q    (in_q),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .pready  (pready),
      .prdata  (prdata),
      .pslverr (pslverr),
      .awid    (awid),
      .awaddr  (awaddr),
      .awlen   (awlen),
      .awsize  (awsize),
      .awburst (awburst),
      .awlock  (awlock),
      .awcache (awcache),
      .awprot  (awprot),
      .awvalid (awvalid),
      .awready (awready),
      .wdata   (wdata),
      .wstrb   (wstrb),
      .wlast   (wlast),
      .wvalid  (wvalid),
      .wready  (wready),
      .bid     (bid),
      .bresp   (bresp),
      .bvalid  (bvalid),
      .bready  (bready),
      .event_in(event_in),
      .pps_out (pps_out),
      .irq     (irq)
  );

endmodule
