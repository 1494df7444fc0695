module drn_top
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // sample ports
    input  logic [    Cfg.num_inputs-1:0]      in_valid,
    input  logic [    Cfg.num_inputs-1:0][3:0] in_i,
    input  logic [    Cfg.num_inputs-1:0][3:0] in_q,
    // apb4 slave
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic [                  15:0]      paddr,
    input  logic [                  31:0]      pwdata,
    input  logic [                   3:0]      pstrb,
    input  logic [                   2:0]      pprot,
    output logic                               pready,
    output logic [                  31:0]      prdata,
    output logic                               pslverr,
    // axi4 write master
    output logic [          AXI_ID_W-1:0]      awid,
    output logic [Cfg.axi_addr_width-1:0]      awaddr,
    output logic [                   7:0]      awlen,
    output logic [                   2:0]      awsize,
    output logic [                   1:0]      awburst,
    output logic                               awlock,
    output logic [                   3:0]      awcache,
    output logic [                   2:0]      awprot,
    output logic                               awvalid,
    input  logic                               awready,
    output logic [        AXI_DATA_W-1:0]      wdata,
    output logic [      AXI_DATA_W/8-1:0]      wstrb,
    output logic                               wlast,
    output logic                               wvalid,
    input  logic                               wready,
    input  logic [          AXI_ID_W-1:0]      bid,
    input  logic [                   1:0]      bresp,
    input  logic                               bvalid,
    output logic                               bready,
    // time and interrupt
    input  logic                               event_in,
    output logic                               pps_out,
    output logic                               irq
);

  localparam int unsigned NUM_INPUTS = Cfg.num_inputs;
  localparam int unsigned NUM_CHANNELS = Cfg.num_channels;

  // assertions sample the synchronized reset, the logic uses it only asynchronously
  /* verilator lint_off SYNCASYNCNET */
  logic core_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  // register bus, whose requests to the host region and absent front ends go unused
  /* verilator lint_off UNUSEDSIGNAL */
  drn_reg_req_t [NUM_REGIONS-1:0] reg_req;
  /* verilator lint_on UNUSEDSIGNAL */
  drn_reg_rsp_t [NUM_REGIONS-1:0] reg_rsp;

  // sample path
  // only input 0's strobe and sample valid act as the master tick
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_INPUTS-1:0] fe_strobe;
  logic [NUM_INPUTS-1:0] fe_sample_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  drn_sample_t [NUM_INPUTS-1:0] fe_sample;
  logic [NUM_INPUTS-1:0] fe_snap_valid;
  drn_snap_sample_t [NUM_INPUTS-1:0] fe_snap_sample;
  logic [NUM_INPUTS-1:0] fe_evt_blank_cap;
  logic [NUM_INPUTS-1:0] fe_evt_sat;
  logic [NUM_INPUTS-1:0] fe_if_write;
  drn_cap_ctl_t cap_ctl;
  drn_tick_t tick;
  drn_epoch_t epoch;

  // snapshot and acquisition
  logic cap_req_valid;
  logic cap_req_ready;
  drn_cap_req_t cap_req;
  logic cap_abort;
  logic cap_done;
  drn_cap_rsp_t cap_rsp;
  logic replay_req_valid;
  logic replay_req_ready;
  drn_replay_req_t replay_req;
  logic replay_valid;
  drn_snap_sample_t replay_sample;
  logic handover_valid;
  logic handover_ready;
  drn_handover_t handover;
  logic research_valid;
  logic research_ready;
  drn_research_t research;

  // channel path
  logic cmd_valid;
  logic cmd_ready;
  drn_chan_cmd_t cmd;
  logic cmd_done_valid;
  drn_cmd_done_t cmd_done;
  logic mbox_valid;
  drn_mbox_t mbox;
  logic [NUM_CHANNELS-1:0] mbox_empty;
  logic mbox_ack_valid;
  drn_mbox_ack_t mbox_ack;
  logic dump_valid;
  logic dump_ready;
  drn_dump_t dump;
  logic meas_valid;
  logic meas_ready;
  drn_meas_t meas;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] chan_gen;
  logic [NUM_CHANNELS-1:0] carrier_sense;

  // data path
  logic sym_valid;
  drn_symbol_t sym;
  logic slip_valid;
  drn_slip_t slip;
  logic init_valid;
  drn_chan_init_t init;
  logic job_valid;
  logic job_ready;
  drn_job_t job;
  logic cw_rd_valid;
  drn_cw_rd_req_t cw_rd;
  logic cw_rsp_valid;
  drn_cw_rd_rsp_t cw_rsp;
  logic frame_valid;
  logic frame_ready;
  drn_frame_t frame;
  logic result_valid;
  drn_frame_result_t result;
  logic msg_valid;
  logic msg_ready;
  drn_msg_entry_t msg;

  // interrupt sources
  logic [NUM_IRQ-1:0] irq_src;
  logic evt_acq_done;
  logic evt_acq_handover;
  logic evt_lock_lost;
  logic evt_released;
  logic evt_sync;
  logic evt_slip;
  logic evt_ldpc_drop;
  logic evt_msg_drop;
  logic evt_event;
  logic evt_pps;

  drn_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (core_rst_n)
  );

  // front ends, input 0 the timing master
  for (genvar n = 0; n < NUM_INPUTS; n++) begin : g_fe
    drn_fe #(
        .Cfg  (Cfg),
        .INDEX(n)
    ) u_fe (
        .clk          (clk),
        .rst_n        (core_rst_n),
        .in_valid     (in_valid[n]),
        .in_i         (in_i[n]),
        .in_q         (in_q[n]),
        .master_strobe(fe_strobe[0]),
        .strobe       (fe_strobe[n]),
        .sample_valid (fe_sample_valid[n]),
        .sample       (fe_sample[n]),
        .snap_valid   (fe_snap_valid[n]),
        .snap_sample  (fe_snap_sample[n]),
        .cap_ctl      (cap_ctl),
        .reg_req      (reg_req[int'(REGION_FE0)+n]),
        .reg_rsp      (reg_rsp[int'(REGION_FE0)+n]),
        .evt_blank_cap(fe_evt_blank_cap[n]),
        .evt_sat      (fe_evt_sat[n]),
        .if_write     (fe_if_write[n])
    );
  end

  // regions of absent front ends answer with an error
  for (genvar n = NUM_INPUTS; n < MAX_INPUTS; n++) begin : g_no_fe
    assign reg_rsp[int'(REGION_FE0)+n] = '{ready: 1'b1, error: 1'b1, rdata: '0};
  end

  drn_time #(
      .Cfg(Cfg)
  ) u_time (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .sample_valid(fe_sample_valid[0]),
      .tick        (tick),
      .epoch       (epoch),
      .event_in    (event_in),
      .pps_out     (pps_out),
      .reg_req     (reg_req[REGION_TIME]),
      .reg_rsp     (reg_rsp[REGION_TIME]),
      .evt_event   (evt_event),
      .evt_pps     (evt_pps)
  );

  drn_snap #(
      .Cfg(Cfg)
  ) u_snap (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .tick            (tick),
      .snap_valid      (fe_snap_valid),
      .snap_sample     (fe_snap_sample),
      .if_write        (fe_if_write),
      .cap_ctl         (cap_ctl),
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
      .reg_req         (reg_req[REGION_SNAP]),
      .reg_rsp         (reg_rsp[REGION_SNAP])
  );

  drn_acq #(
      .Cfg(Cfg)
  ) u_acq (
      .clk             (clk),
      .rst_n           (core_rst_n),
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
      .reg_req         (reg_req[REGION_ACQ]),
      .reg_rsp         (reg_rsp[REGION_ACQ]),
      .evt_done        (evt_acq_done),
      .evt_handover    (evt_acq_handover)
  );

  drn_corr #(
      .Cfg(Cfg)
  ) u_corr (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .tick          (tick),
      .samples       (fe_sample),
      .epoch         (epoch),
      .carrier_sense (carrier_sense),
      .mbox_valid    (mbox_valid),
      .mbox          (mbox),
      .mbox_empty    (mbox_empty),
      .mbox_ack_valid(mbox_ack_valid),
      .mbox_ack      (mbox_ack),
      .dump_valid    (dump_valid),
      .dump_ready    (dump_ready),
      .dump          (dump),
      .meas_valid    (meas_valid),
      .meas_ready    (meas_ready),
      .meas          (meas),
      .reg_req       (reg_req[REGION_CORR]),
      .reg_rsp       (reg_rsp[REGION_CORR])
  );

  drn_trk #(
      .Cfg(Cfg)
  ) u_trk (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .tick          (tick),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd           (cmd),
      .cmd_done_valid(cmd_done_valid),
      .cmd_done      (cmd_done),
      .handover_valid(handover_valid),
      .handover_ready(handover_ready),
      .handover      (handover),
      .research_valid(research_valid),
      .research_ready(research_ready),
      .research      (research),
      .dump_valid    (dump_valid),
      .dump_ready    (dump_ready),
      .dump          (dump),
      .mbox_valid    (mbox_valid),
      .mbox          (mbox),
      .mbox_empty    (mbox_empty),
      .mbox_ack_valid(mbox_ack_valid),
      .mbox_ack      (mbox_ack),
      .sym_valid     (sym_valid),
      .sym           (sym),
      .slip_valid    (slip_valid),
      .slip          (slip),
      .init_valid    (init_valid),
      .init          (init),
      .chan_gen      (chan_gen),
      .carrier_sense (carrier_sense),
      .reg_req       (reg_req[REGION_TRK]),
      .reg_rsp       (reg_rsp[REGION_TRK]),
      .evt_lock_lost (evt_lock_lost),
      .evt_released  (evt_released)
  );

  drn_fsync #(
      .Cfg(Cfg)
  ) u_fsync (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .sym_valid   (sym_valid),
      .sym         (sym),
      .init_valid  (init_valid),
      .init        (init),
      .result_valid(result_valid),
      .result      (result),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job         (job),
      .cw_rd_valid (cw_rd_valid),
      .cw_rd       (cw_rd),
      .cw_rsp_valid(cw_rsp_valid),
      .cw_rsp      (cw_rsp),
      .slip_valid  (slip_valid),
      .slip        (slip),
      .reg_req     (reg_req[REGION_FSYNC]),
      .reg_rsp     (reg_rsp[REGION_FSYNC]),
      .evt_sync    (evt_sync),
      .evt_slip    (evt_slip)
  );

  drn_ldpc #(
      .Cfg(Cfg)
  ) u_ldpc (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .chan_gen    (chan_gen),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job         (job),
      .cw_rd_valid (cw_rd_valid),
      .cw_rd       (cw_rd),
      .cw_rsp_valid(cw_rsp_valid),
      .cw_rsp      (cw_rsp),
      .frame_valid (frame_valid),
      .frame_ready (frame_ready),
      .frame       (frame),
      .reg_req     (reg_req[REGION_LDPC]),
      .reg_rsp     (reg_rsp[REGION_LDPC]),
      .evt_drop    (evt_ldpc_drop)
  );

  drn_msg #(
      .Cfg(Cfg)
  ) u_msg (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .init_valid  (init_valid),
      .init        (init),
      .frame_valid (frame_valid),
      .frame_ready (frame_ready),
      .frame       (frame),
      .entry_valid (msg_valid),
      .entry_ready (msg_ready),
      .entry       (msg),
      .result_valid(result_valid),
      .result      (result),
      .reg_req     (reg_req[REGION_MSG]),
      .reg_rsp     (reg_rsp[REGION_MSG]),
      .evt_drop    (evt_msg_drop)
  );

  always_comb begin
    irq_src = '0;
    irq_src[IRQ_ACQ_DONE] = evt_acq_done;
    irq_src[IRQ_ACQ_HANDOVER] = evt_acq_handover;
    irq_src[IRQ_LOCK_LOST] = evt_lock_lost;
    irq_src[IRQ_CHAN_RELEASED] = evt_released;
    irq_src[IRQ_SLIP] = evt_slip;
    irq_src[IRQ_FRAME_SYNC] = evt_sync;
    irq_src[IRQ_LDPC_DROP] = evt_ldpc_drop;
    irq_src[IRQ_MSG_DROP] = evt_msg_drop;
    irq_src[IRQ_EVENT] = evt_event;
    irq_src[IRQ_PPS] = evt_pps;
    irq_src[IRQ_FE_BLANK_CAP] = |fe_evt_blank_cap;
    irq_src[IRQ_FE_SAT] = |fe_evt_sat;
  end

  // cmd done, start fail and the ring sources are raised inside the host
  drn_host #(
      .Cfg(Cfg)
  ) u_host (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .awid          (awid),
      .awaddr        (awaddr),
      .awlen         (awlen),
      .awsize        (awsize),
      .awburst       (awburst),
      .awlock        (awlock),
      .awcache       (awcache),
      .awprot        (awprot),
      .awvalid       (awvalid),
      .awready       (awready),
      .wdata         (wdata),
      .wstrb         (wstrb),
      .wlast         (wlast),
      .wvalid        (wvalid),
      .wready        (wready),
      .bid           (bid),
      .bresp         (bresp),
      .bvalid        (bvalid),
      .bready        (bready),
      .irq           (irq),
      .reg_req       (reg_req),
      .reg_rsp       (reg_rsp),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd           (cmd),
      .cmd_done_valid(cmd_done_valid),
      .cmd_done      (cmd_done),
      .msg_valid     (msg_valid),
      .msg_ready     (msg_ready),
      .msg           (msg),
      .meas_valid    (meas_valid),
      .meas_ready    (meas_ready),
      .meas          (meas),
      .irq_src       (irq_src)
  );

  // host region 0 is decoded inside drn_host
  assign reg_rsp[REGION_HOST] = '0;

endmodule
