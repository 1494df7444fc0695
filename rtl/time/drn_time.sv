module drn_time
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic clk,
    input  logic rst_n,
    input  logic sample_valid,
    output drn_tick_t tick,
    output drn_epoch_t epoch,
    input  logic event_in,
    output logic pps_out,
    input  drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_event,
    output logic evt_pps
);

  assign tick = '0;
  assign epoch = '0;
  assign pps_out = '0;
  assign reg_rsp = '0;
  assign evt_event = '0;
  assign evt_pps = '0;

endmodule
