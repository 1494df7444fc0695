module drn_msg
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic clk,
    input  logic rst_n,
    input  logic init_valid,
    input  drn_chan_init_t init,
    input  logic frame_valid,
    output logic frame_ready,
    input  drn_frame_t frame,
    output logic entry_valid,
    input  logic entry_ready,
    output drn_msg_entry_t entry,
    output logic result_valid,
    output drn_frame_result_t result,
    input  drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_drop
);

  assign frame_ready = '0;
  assign entry_valid = '0;
  assign entry = '0;
  assign result_valid = '0;
  assign result = '0;
  assign reg_rsp = '0;
  assign evt_drop = '0;

endmodule
