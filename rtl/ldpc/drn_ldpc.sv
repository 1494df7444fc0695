module drn_ldpc
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic clk,
    input  logic rst_n,
    input  logic [Cfg.num_channels-1:0][GEN_W-1:0] chan_gen,
    input  logic job_valid,
    output logic job_ready,
    input  drn_job_t job,
    output logic cw_rd_valid,
    output drn_cw_rd_req_t cw_rd,
    input  logic cw_rsp_valid,
    input  drn_cw_rd_rsp_t cw_rsp,
    output logic frame_valid,
    input  logic frame_ready,
    output drn_frame_t frame,
    input  drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_drop
);

  assign job_ready = '0;
  assign cw_rd_valid = '0;
  assign cw_rd = '0;
  assign frame_valid = '0;
  assign frame = '0;
  assign reg_rsp = '0;
  assign evt_drop = '0;

endmodule
