module drn_fe
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    parameter int unsigned INDEX = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    input  logic [3:0] in_i,
    input  logic [3:0] in_q,
    input  logic master_strobe,
    output logic strobe,
    output logic sample_valid,
    output drn_sample_t sample,
    output logic snap_valid,
    output drn_snap_sample_t snap_sample,
    input  drn_cap_ctl_t cap_ctl,
    input  drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_blank_cap,
    output logic evt_sat
);

  assign strobe = '0;
  assign sample_valid = '0;
  assign sample = '0;
  assign snap_valid = '0;
  assign snap_sample = '0;
  assign reg_rsp = '0;
  assign evt_blank_cap = '0;
  assign evt_sat = '0;

endmodule
