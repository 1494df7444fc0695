module drn_acq
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic clk,
    input  logic rst_n,
    input  drn_tick_t tick,
    input  logic research_valid,
    output logic research_ready,
    input  drn_research_t research,
    input  logic [Cfg.num_channels-1:0][GEN_W-1:0] chan_gen,
    output logic cap_req_valid,
    input  logic cap_req_ready,
    output drn_cap_req_t cap_req,
    output logic cap_abort,
    input  logic cap_done,
    input  drn_cap_rsp_t cap_rsp,
    output logic replay_req_valid,
    input  logic replay_req_ready,
    output drn_replay_req_t replay_req,
    input  logic replay_valid,
    input  drn_snap_sample_t replay_sample,
    output logic handover_valid,
    input  logic handover_ready,
    output drn_handover_t handover,
    input  drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_done,
    output logic evt_handover
);

  assign research_ready = '0;
  assign cap_req_valid = '0;
  assign cap_req = '0;
  assign cap_abort = '0;
  assign replay_req_valid = '0;
  assign replay_req = '0;
  assign handover_valid = '0;
  assign handover = '0;
  assign reg_rsp = '0;
  assign evt_done = '0;
  assign evt_handover = '0;

endmodule
