module drn_host
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic clk,
    input  logic rst_n,
    input  logic psel,
    input  logic penable,
    input  logic pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [3:0] pstrb,
    input  logic [2:0] pprot,
    output logic pready,
    output logic [31:0] prdata,
    output logic pslverr,
    output logic [AXI_ID_W-1:0] awid,
    output logic [Cfg.axi_addr_width-1:0] awaddr,
    output logic [7:0] awlen,
    output logic [2:0] awsize,
    output logic [1:0] awburst,
    output logic awlock,
    output logic [3:0] awcache,
    output logic [2:0] awprot,
    output logic awvalid,
    input  logic awready,
    output logic [AXI_DATA_W-1:0] wdata,
    output logic [AXI_DATA_W/8-1:0] wstrb,
    output logic wlast,
    output logic wvalid,
    input  logic wready,
    input  logic [AXI_ID_W-1:0] bid,
    input  logic [1:0] bresp,
    input  logic bvalid,
    output logic bready,
    output logic irq,
    output drn_reg_req_t [NUM_REGIONS-1:0] reg_req,
    input  drn_reg_rsp_t [NUM_REGIONS-1:0] reg_rsp,
    output logic cmd_valid,
    input  logic cmd_ready,
    output drn_chan_cmd_t cmd,
    input  logic cmd_done_valid,
    input  drn_cmd_done_t cmd_done,
    input  logic msg_valid,
    output logic msg_ready,
    input  drn_msg_entry_t msg,
    input  logic meas_valid,
    output logic meas_ready,
    input  drn_meas_t meas,
    input  logic [NUM_IRQ-1:0] irq_src
);

  assign pready = '0;
  assign prdata = '0;
  assign pslverr = '0;
  assign awid = '0;
  assign awaddr = '0;
  assign awlen = '0;
  assign awsize = '0;
  assign awburst = '0;
  assign awlock = '0;
  assign awcache = '0;
  assign awprot = '0;
  assign awvalid = '0;
  assign wdata = '0;
  assign wstrb = '0;
  assign wlast = '0;
  assign wvalid = '0;
  assign bready = '0;
  assign irq = '0;
  assign reg_req = '0;
  assign cmd_valid = '0;
  assign cmd = '0;
  assign msg_ready = '0;
  assign meas_ready = '0;

endmodule
