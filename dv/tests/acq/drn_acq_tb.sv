module drn_acq_tb
  import drn_pkg::*;
#(
`ifdef DRN_ACQ_LARGE
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
`else
    // small lane count with three inputs, so that reuse across inputs can be tested
    parameter drn_cfg_t Cfg = '{
        num_inputs: 3,
        num_engines: 2,
        num_channels: 20,
        num_lanes: 256,
        axi_addr_width: 40
    }
`endif
) (
    input logic clk,
    input logic rst_n,
    input drn_tick_t tick,
    input logic [Cfg.num_inputs-1:0] snap_valid,
    input drn_snap_sample_t [Cfg.num_inputs-1:0] snap_sample,
    input logic [Cfg.num_inputs-1:0] if_write,
    output drn_cap_ctl_t cap_ctl,
    input logic research_valid,
    output logic research_ready,
    input drn_research_t research,
    input logic [Cfg.num_channels-1:0][GEN_W-1:0] chan_gen,
    output logic handover_valid,
    input logic handover_ready,
    output drn_handover_t handover,
    input drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    input drn_reg_req_t snap_reg_req,
    output drn_reg_rsp_t snap_reg_rsp,
    output logic evt_done,
    output logic evt_handover,
    output logic cap_req_valid,
    output logic cap_req_ready,
    output drn_cap_req_t cap_req,
    output logic cap_abort,
    output logic cap_done,
    output drn_cap_rsp_t cap_rsp,
    output logic replay_req_valid,
    output logic replay_req_ready,
    output drn_replay_req_t replay_req,
    output logic replay_valid,
    output drn_snap_sample_t replay_sample,
    input logic cap_hold,
    input logic replay_hold
);

  // the testbench can hold either request of drn_acq unaccepted
  logic snap_cap_req_ready;
  logic snap_replay_req_ready;

  assign cap_req_ready = snap_cap_req_ready && !cap_hold;
  assign replay_req_ready = snap_replay_req_ready && !replay_hold;

  drn_snap #(
      .Cfg(Cfg)
  ) u_snap (
      .clk             (clk),
      .rst_n           (rst_n),
      .tick            (tick),
      .snap_valid      (snap_valid),
      .snap_sample     (snap_sample),
      .if_write        (if_write),
      .cap_ctl         (cap_ctl),
      .cap_req_valid   (cap_req_valid && !cap_hold),
      .cap_req_ready   (snap_cap_req_ready),
      .cap_req         (cap_req),
      .cap_abort       (cap_abort),
      .cap_done        (cap_done),
      .cap_rsp         (cap_rsp),
      .replay_req_valid(replay_req_valid && !replay_hold),
      .replay_req_ready(snap_replay_req_ready),
      .replay_req      (replay_req),
      .replay_valid    (replay_valid),
      .replay_sample   (replay_sample),
      .reg_req         (snap_reg_req),
      .reg_rsp         (snap_reg_rsp)
  );

  drn_acq #(
      .Cfg(Cfg)
  ) u_acq (
      .clk             (clk),
      .rst_n           (rst_n),
      .tick            (tick),
      .research_valid  (research_valid),
      .research_ready  (research_ready),
      .research        (research),
      .chan_gen        (chan_gen),
      .cap_req_valid   (cap_req_valid),
      .cap_req_ready   (cap_req_ready),
      .cap_req         (cap_req),
      .cap_abort       (cap_abort),
      .cap_done        (cap_done),
      .cap_rsp         (cap_rsp),
      .replay_req_valid(replay_req_valid),
      .replay_req_ready(replay_req_ready),
      .replay_req      (replay_req),
      .replay_valid    (replay_valid),
      .replay_sample   (replay_sample),
      .handover_valid  (handover_valid),
      .handover_ready  (handover_ready),
      .handover        (handover),
      .reg_req         (reg_req),
      .reg_rsp         (reg_rsp),
      .evt_done        (evt_done),
      .evt_handover    (evt_handover)
  );

endmodule

// reports every 256-bit and 384-bit RAM write to the testbench, which keeps its own image of each RAM
module drn_acq_tb_probe #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ADDR_W = 8
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata
);

  import "DPI-C" function int acq_probe_register(input string path);
  import "DPI-C" function void acq_probe_write(
    input int handle,
    input int address,
    input bit [383:0] data
  );

  if (WIDTH == 256 || WIDTH == 384) begin : g_wide
    int handle;

    initial handle = acq_probe_register($sformatf("%m"));

    always @(posedge clk) begin
      if (en && we) acq_probe_write(handle, int'(addr), 384'(wdata));
    end
  end

endmodule

bind drn_ram_sp drn_acq_tb_probe #(
    .WIDTH($bits(wdata)),
    .ADDR_W($bits(addr))
) u_acq_probe (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata)
);
