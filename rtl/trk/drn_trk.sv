module drn_trk
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic clk,
    input  logic rst_n,
    input  drn_tick_t tick,
    input  logic cmd_valid,
    output logic cmd_ready,
    input  drn_chan_cmd_t cmd,
    output logic cmd_done_valid,
    output drn_cmd_done_t cmd_done,
    input  logic handover_valid,
    output logic handover_ready,
    input  drn_handover_t handover,
    output logic research_valid,
    input  logic research_ready,
    output drn_research_t research,
    input  logic dump_valid,
    output logic dump_ready,
    input  drn_dump_t dump,
    output logic mbox_valid,
    input  logic mbox_ready,
    output drn_mbox_t mbox,
    input  logic mbox_ack_valid,
    input  drn_mbox_ack_t mbox_ack,
    output logic sym_valid,
    output drn_symbol_t sym,
    input  logic slip_valid,
    input  drn_slip_t slip,
    output logic init_valid,
    output drn_chan_init_t init,
    output logic [Cfg.num_channels-1:0][GEN_W-1:0] chan_gen,
    input  drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_lock_lost,
    output logic evt_released
);

  assign cmd_ready = '0;
  assign cmd_done_valid = '0;
  assign cmd_done = '0;
  assign handover_ready = '0;
  assign research_valid = '0;
  assign research = '0;
  assign dump_ready = '0;
  assign mbox_valid = '0;
  assign mbox = '0;
  assign sym_valid = '0;
  assign sym = '0;
  assign init_valid = '0;
  assign init = '0;
  assign chan_gen = '0;
  assign reg_rsp = '0;
  assign evt_lock_lost = '0;
  assign evt_released = '0;

endmodule
