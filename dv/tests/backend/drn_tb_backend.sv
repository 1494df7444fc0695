module drn_tb_backend
  import drn_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic              [DRN_CFG_SMALL.num_channels-1:0][GEN_W-1:0] chan_gen,
    input  logic                                                          sym_valid,
    input  drn_symbol_t                                                   sym,
    input  logic                                                          init_valid,
    input  drn_chan_init_t                                                init,
    input  logic              [                           1:0]            reg_sel,
    input  drn_reg_req_t                                                  reg_req,
    output drn_reg_rsp_t                                                  reg_rsp,
    output logic                                                          job_valid,
    output drn_job_t                                                      job,
    output logic                                                          result_valid,
    output drn_frame_result_t                                             result,
    output logic                                                          entry_valid,
    input  logic                                                          entry_ready,
    output drn_msg_entry_t                                                entry,
    output logic                                                          evt_sync,
    output logic                                                          evt_slip,
    output logic                                                          ldpc_drop,
    output logic                                                          msg_drop
);

  localparam drn_cfg_t Cfg = DRN_CFG_SMALL;

  logic           job_ready;
  logic           cw_rd_valid;
  drn_cw_rd_req_t cw_rd;
  logic           cw_rsp_valid;
  drn_cw_rd_rsp_t cw_rsp;
  logic           frame_valid;
  logic           frame_ready;
  drn_frame_t     frame;
  logic           slip_valid;
  drn_slip_t      slip;
  drn_reg_req_t   fsync_req;
  drn_reg_req_t   ldpc_req;
  drn_reg_req_t   msg_req;
  drn_reg_rsp_t   fsync_rsp;
  drn_reg_rsp_t   ldpc_rsp;
  drn_reg_rsp_t   msg_rsp;

  // register select: 0 frame sync, 1 decoder, 2 messages
  always_comb begin
    fsync_req       = reg_req;
    ldpc_req        = reg_req;
    msg_req         = reg_req;
    fsync_req.valid = reg_req.valid && reg_sel == 2'd0;
    ldpc_req.valid  = reg_req.valid && reg_sel == 2'd1;
    msg_req.valid   = reg_req.valid && reg_sel == 2'd2;
    unique case (reg_sel)
      2'd0:    reg_rsp = fsync_rsp;
      2'd1:    reg_rsp = ldpc_rsp;
      default: reg_rsp = msg_rsp;
    endcase
  end

  drn_fsync #(
      .Cfg(Cfg)
  ) u_fsync (
      .clk         (clk),
      .rst_n       (rst_n),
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
      .reg_req     (fsync_req),
      .reg_rsp     (fsync_rsp),
      .evt_sync    (evt_sync),
      .evt_slip    (evt_slip)
  );

  drn_ldpc #(
      .Cfg(Cfg)
  ) u_ldpc (
      .clk         (clk),
      .rst_n       (rst_n),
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
      .reg_req     (ldpc_req),
      .reg_rsp     (ldpc_rsp),
      .evt_drop    (ldpc_drop)
  );

  drn_msg #(
      .Cfg(Cfg)
  ) u_msg (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid  (init_valid),
      .init        (init),
      .frame_valid (frame_valid),
      .frame_ready (frame_ready),
      .frame       (frame),
      .entry_valid (entry_valid),
      .entry_ready (entry_ready),
      .entry       (entry),
      .result_valid(result_valid),
      .result      (result),
      .reg_req     (msg_req),
      .reg_rsp     (msg_rsp),
      .evt_drop    (msg_drop)
  );

endmodule
