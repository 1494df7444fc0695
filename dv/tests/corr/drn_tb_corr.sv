module drn_tb_corr
  import drn_pkg::*;
#(
    // three inputs on two engines, so input selection is seen on a build that simulates fast
    parameter drn_cfg_t Cfg = '{
        num_inputs: 3,
        num_engines: 2,
        num_channels: 20,
        num_lanes: 256,
        axi_addr_width: 40
    }
) (
    input logic clk,
    input logic rst_n,
    input drn_tick_t tick,
    input drn_sample_t [Cfg.num_inputs-1:0] samples,
    input drn_epoch_t epoch,
    input logic [Cfg.num_channels-1:0] carrier_sense,
    input logic mbox_valid,
    output logic mbox_ready,
    input drn_mbox_t mbox,
    output logic mbox_ack_valid,
    output drn_mbox_ack_t mbox_ack,
    output logic dump_valid,
    input logic dump_ready,
    output drn_dump_t dump,
    output logic meas_valid,
    input logic meas_ready,
    output drn_meas_t meas,
    input drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp
);

  logic [Cfg.num_channels-1:0] mbox_empty;
  logic running;

  // the writer's view: its channel's empty flag, or any cycle after the first for a channel beyond the build
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign mbox_ready = (32'(mbox.channel) < Cfg.num_channels) ? mbox_empty[mbox.channel] : running;

  drn_corr #(
      .Cfg(Cfg)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .tick(tick),
      .samples(samples),
      .epoch(epoch),
      .carrier_sense(carrier_sense),
      .mbox_valid(mbox_valid),
      .mbox(mbox),
      .mbox_empty(mbox_empty),
      .mbox_ack_valid(mbox_ack_valid),
      .mbox_ack(mbox_ack),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .dump(dump),
      .meas_valid(meas_valid),
      .meas_ready(meas_ready),
      .meas(meas),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp)
  );

endmodule
