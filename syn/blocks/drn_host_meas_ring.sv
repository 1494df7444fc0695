module drn_host_meas_ring
  import drn_pkg::*;
  import drn_host_pkg::*;
#(
    localparam int unsigned ADDR_W = DRN_CFG_LARGE.axi_addr_width
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    output logic                           in_ready,
    input  drn_meas_entry_t                in_entry,
    input  logic             [COUNT_W-1:0] in_tag,
    input  logic             [COUNT_W-1:0] current_tag,
    input  drn_ring_cfg_t                  cfg,
    output drn_ring_status_t               status,
    output logic                           issue_valid,
    input  logic                           issue_ready,
    output drn_meas_entry_t                issue_entry,
    output logic             [ ADDR_W-1:0] issue_addr,
    input  logic                           resp_valid,
    input  logic                           resp_error
);

  // measurement ring of drn_host_ring_writer
  drn_host_ring #(
      .T           (drn_meas_entry_t),
      .TAG_W       (COUNT_W),
      .FIFO_DEPTH  (MEAS_FIFO_DEPTH),
      .DROP_ON_FULL(1'b0),
      .EPOCH_CHECK (1'b1),
      .ENTRY_SHIFT (MEAS_ENTRY_SHIFT),
      .ADDR_W      (ADDR_W)
  ) u_ring (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_entry   (in_entry),
      .in_tag     (in_tag),
      .current_tag(current_tag),
      .cfg        (cfg),
      .status     (status),
      .issue_valid(issue_valid),
      .issue_ready(issue_ready),
      .issue_entry(issue_entry),
      .issue_addr (issue_addr),
      .resp_valid (resp_valid),
      .resp_error (resp_error)
  );

endmodule
