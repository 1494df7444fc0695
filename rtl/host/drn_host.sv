module drn_host
  import drn_pkg::*;
  import drn_host_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic           [                  15:0] paddr,
    input  logic           [                  31:0] pwdata,
    input  logic           [                   3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // every access is served whatever its protection attributes
    input  logic           [                   2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                    pready,
    output logic           [                  31:0] prdata,
    output logic                                    pslverr,
    output logic           [          AXI_ID_W-1:0] awid,
    output logic           [Cfg.axi_addr_width-1:0] awaddr,
    output logic           [                   7:0] awlen,
    output logic           [                   2:0] awsize,
    output logic           [                   1:0] awburst,
    output logic                                    awlock,
    output logic           [                   3:0] awcache,
    output logic           [                   2:0] awprot,
    output logic                                    awvalid,
    input  logic                                    awready,
    output logic           [        AXI_DATA_W-1:0] wdata,
    output logic           [      AXI_DATA_W/8-1:0] wstrb,
    output logic                                    wlast,
    output logic                                    wvalid,
    input  logic                                    wready,
    input  logic           [          AXI_ID_W-1:0] bid,
    input  logic           [                   1:0] bresp,
    input  logic                                    bvalid,
    output logic                                    bready,
    output logic                                    irq,
    output drn_reg_req_t   [       NUM_REGIONS-1:0] reg_req,
    // verilator lint_off UNUSEDSIGNAL
    // the host region is answered inside this unit
    input  drn_reg_rsp_t   [       NUM_REGIONS-1:0] reg_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                    cmd_valid,
    input  logic                                    cmd_ready,
    output drn_chan_cmd_t                           cmd,
    input  logic                                    cmd_done_valid,
    input  drn_cmd_done_t                           cmd_done,
    input  logic                                    msg_valid,
    output logic                                    msg_ready,
    input  drn_msg_entry_t                          msg,
    input  logic                                    meas_valid,
    output logic                                    meas_ready,
    input  drn_meas_t                               meas,
    input  logic           [           NUM_IRQ-1:0] irq_src
);

  drn_reg_req_t [NUM_REGIONS-1:0] bus_req;
  drn_reg_rsp_t [NUM_REGIONS-1:0] bus_rsp;
  drn_reg_rsp_t host_rsp;
  logic bus_timeout;
  drn_ring_cfg_t [NUM_RINGS-1:0] ring_cfg;
  drn_ring_status_t [NUM_RINGS-1:0] ring_status;

  drn_meas_entry_t meas_entry;
  logic meas_entry_valid;
  logic meas_take;
  logic epoch_valid;
  logic [COUNT_W-1:0] epoch;

  // register bus
  drn_host_apb u_apb (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .reg_req      (bus_req),
      .reg_rsp      (bus_rsp),
      .timeout_event(bus_timeout)
  );

  always_comb begin
    reg_req = bus_req;
    reg_req[REGION_HOST] = '0;
    bus_rsp = reg_rsp;
    bus_rsp[REGION_HOST] = host_rsp;
  end

  drn_host_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .req           (bus_req[REGION_HOST]),
      .rsp           (host_rsp),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd           (cmd),
      .cmd_done_valid(cmd_done_valid),
      .cmd_done      (cmd_done),
      .irq_src       (irq_src),
      .irq           (irq),
      .bus_timeout   (bus_timeout),
      .ring_cfg      (ring_cfg),
      .ring_status   (ring_status)
  );

  // measurement entry layout
  always_comb begin
    meas_entry = '0;
    meas_entry.marker = MEAS_MARKER;
    meas_entry.channel = 8'(meas.channel);
    meas_entry.gen = meas.gen;
    meas_entry.cn0 = meas.cn0;
    meas_entry.lock = meas.lock;
    meas_entry.chip = meas.chip;
    meas_entry.count = meas.count;
    meas_entry.offset = meas.offset;
    meas_entry.epoch = meas.epoch;
    meas_entry.code_fraction = meas.code_fraction;
    meas_entry.carrier_cycles = meas.carrier_cycles;
    meas_entry.carrier_fraction = meas.carrier_fraction;
    meas_entry.carrier_word = meas.carrier_word;
  end

  // inactive channels are consumed without an entry
  assign meas_entry_valid = meas_valid && meas.active;
  assign meas_take = meas_valid && meas_ready;

  // epoch in progress, any record with another count starts a new one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_valid <= 1'b0;
      epoch <= '0;
    end else if (meas_take && (!epoch_valid || meas.count != epoch)) begin
      epoch_valid <= 1'b1;
      epoch <= meas.count;
    end
  end

  drn_host_ring_writer #(
      .ADDR_W    (Cfg.axi_addr_width),
      .MSG_T     (drn_msg_entry_t),
      .MEAS_T    (drn_meas_entry_t),
      .MEAS_TAG_W(COUNT_W),
      .MSG_SHIFT (MSG_ENTRY_SHIFT),
      .MEAS_SHIFT(MEAS_ENTRY_SHIFT)
  ) u_rings (
      .clk        (clk),
      .rst_n      (rst_n),
      .msg_valid  (msg_valid),
      .msg_ready  (msg_ready),
      .msg_entry  (msg),
      .meas_valid (meas_entry_valid),
      .meas_ready (meas_ready),
      .meas_entry (meas_entry),
      .meas_tag   (meas.count),
      .meas_epoch (epoch),
      .ring_cfg   (ring_cfg),
      .ring_status(ring_status),
      .awid       (awid),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awsize     (awsize),
      .awburst    (awburst),
      .awlock     (awlock),
      .awcache    (awcache),
      .awprot     (awprot),
      .awvalid    (awvalid),
      .awready    (awready),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .wlast      (wlast),
      .wvalid     (wvalid),
      .wready     (wready),
      .bid        (bid),
      .bresp      (bresp),
      .bvalid     (bvalid),
      .bready     (bready)
  );

`ifndef SYNTHESIS
  a_meas_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_valid && !meas_ready |=> meas_valid && $stable(
      meas
  ))
  else $error("drn_host: measurement record changed before meas_ready");
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !msg_ready && !meas_ready && !pready && !bready)
  else $error("drn_host: a port accepted a transfer during reset");
`endif

endmodule
