module drn_ldpc_queue_formal
  import drn_pkg::*;
  import drn_ldpc_pkg::*;
(
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic           [DRN_CFG_SMALL.num_channels-1:0][GEN_W-1:0] chan_gen,
    input logic                                                       job_valid,
    input drn_job_t                                                   job,
    input logic                                                       cw_rsp_valid,
    input drn_cw_rd_rsp_t                                             cw_rsp,
    input logic                                                       frame_ready,
    input drn_reg_req_t                                               reg_req
);

  localparam logic [2:0] STATE_FETCH = 3'd1;
  localparam logic [2:0] STATE_READ = 3'd2;

  logic job_ready;
  logic cw_rd_valid;
  drn_cw_rd_req_t cw_rd;
  logic frame_valid;
  drn_frame_t frame;
  drn_reg_rsp_t reg_rsp;
  logic evt_drop;

  // verilator lint_off PROCASSINIT
  // the solver starts from this value, every other register is reset
  logic init = 1'b1;
  // verilator lint_on PROCASSINIT

  drn_ldpc #(
      .Cfg(DRN_CFG_SMALL)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .chan_gen    (chan_gen),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job         (job),
      .cw_rd_valid (cw_rd_valid),
      .cw_rd       (cw_rd),
      .cw_rsp_valid(cw_rsp_valid),
      .cw_rsp      (cw_rsp),
      .frame_valid (frame_valid),
      .frame_ready (frame_ready),
      .frame       (frame),
      .reg_req     (reg_req),
      .reg_rsp     (reg_rsp),
      .evt_drop    (evt_drop)
  );

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

`ifdef FORMAL
  always_comb begin
    if (init) begin
      assume (!rst_n);
    end
  end
`endif

  // head job taken by a free decoder, then its first codeword read
  logic fetch_due;
  logic start_due;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_due <= 1'b0;
      start_due <= 1'b0;
    end else begin
      fetch_due <= dut.queue_pop;
      start_due <= fetch_due && !dut.flush && !dut.fetch_stale;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n && !init) begin
      assert (!fetch_due || (dut.state == STATE_FETCH && dut.queue_pop_valid));
      assert (!start_due || dut.state == STATE_READ);
      cover (start_due);
    end
  end
`endif

endmodule
