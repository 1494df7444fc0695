module drn_snap
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic clk,
    input  logic rst_n,
    input  drn_tick_t tick,
    input  logic [Cfg.num_inputs-1:0] snap_valid,
    input  drn_snap_sample_t [Cfg.num_inputs-1:0] snap_sample,
    output drn_cap_ctl_t cap_ctl,
    input  logic cap_req_valid,
    output logic cap_req_ready,
    input  drn_cap_req_t cap_req,
    input  logic cap_abort,
    output logic cap_done,
    output drn_cap_rsp_t cap_rsp,
    input  logic replay_req_valid,
    output logic replay_req_ready,
    input  drn_replay_req_t replay_req,
    output logic replay_valid,
    output drn_snap_sample_t replay_sample,
    input  drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp
);

  assign cap_ctl = '0;
  assign cap_req_ready = '0;
  assign cap_done = '0;
  assign cap_rsp = '0;
  assign replay_req_ready = '0;
  assign replay_valid = '0;
  assign replay_sample = '0;
  assign reg_rsp = '0;

endmodule
