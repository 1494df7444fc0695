module drn_corr
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic clk,
    input  logic rst_n,
    input  drn_tick_t tick,
    input  drn_sample_t [Cfg.num_inputs-1:0] samples,
    input  drn_epoch_t epoch,
    input  logic mbox_valid,
    output logic mbox_ready,
    input  drn_mbox_t mbox,
    output logic mbox_ack_valid,
    output drn_mbox_ack_t mbox_ack,
    output logic dump_valid,
    input  logic dump_ready,
    output drn_dump_t dump,
    output logic meas_valid,
    input  logic meas_ready,
    output drn_meas_t meas,
    input  drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp
);

  assign mbox_ready = '0;
  assign mbox_ack_valid = '0;
  assign mbox_ack = '0;
  assign dump_valid = '0;
  assign dump = '0;
  assign meas_valid = '0;
  assign meas = '0;
  assign reg_rsp = '0;

endmodule
