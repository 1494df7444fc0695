module drn_fsync
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic clk,
    input  logic rst_n,
    input  logic sym_valid,
    input  drn_symbol_t sym,
    input  logic init_valid,
    input  drn_chan_init_t init,
    input  logic result_valid,
    input  drn_frame_result_t result,
    output logic job_valid,
    input  logic job_ready,
    output drn_job_t job,
    input  logic cw_rd_valid,
    input  drn_cw_rd_req_t cw_rd,
    output logic cw_rsp_valid,
    output drn_cw_rd_rsp_t cw_rsp,
    output logic slip_valid,
    output drn_slip_t slip,
    input  drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_sync,
    output logic evt_slip
);

  assign job_valid = '0;
  assign job = '0;
  assign cw_rsp_valid = '0;
  assign cw_rsp = '0;
  assign slip_valid = '0;
  assign slip = '0;
  assign reg_rsp = '0;
  assign evt_sync = '0;
  assign evt_slip = '0;

endmodule
