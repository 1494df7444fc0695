module drn_fsync_small
  import drn_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              sym_valid,
    input  drn_symbol_t       sym,
    input  logic              init_valid,
    input  drn_chan_init_t    init,
    input  logic              result_valid,
    input  drn_frame_result_t result,
    output logic              job_valid,
    input  logic              job_ready,
    output drn_job_t          job,
    input  logic              cw_rd_valid,
    input  drn_cw_rd_req_t    cw_rd,
    output logic              cw_rsp_valid,
    output drn_cw_rd_rsp_t    cw_rsp,
    output logic              slip_valid,
    output drn_slip_t         slip,
    input  drn_reg_req_t      reg_req,
    output drn_reg_rsp_t      reg_rsp,
    output logic              evt_sync,
    output logic              evt_slip
);

  drn_fsync #(
      .Cfg(DRN_CFG_SMALL)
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
      .reg_req     (reg_req),
      .reg_rsp     (reg_rsp),
      .evt_sync    (evt_sync),
      .evt_slip    (evt_slip)
  );

endmodule
