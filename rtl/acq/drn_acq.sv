module drn_acq
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input drn_tick_t tick,
    input logic research_valid,
    output logic research_ready,
    input drn_research_t research,
    input logic [Cfg.num_channels-1:0][GEN_W-1:0] chan_gen,
    output logic cap_req_valid,
    input logic cap_req_ready,
    output drn_cap_req_t cap_req,
    output logic cap_abort,
    input logic cap_done,
    input drn_cap_rsp_t cap_rsp,
    output logic replay_req_valid,
    input logic replay_req_ready,
    output drn_replay_req_t replay_req,
    input logic replay_valid,
    input drn_snap_sample_t replay_sample,
    output logic handover_valid,
    input logic handover_ready,
    output drn_handover_t handover,
    input drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_done,
    output logic evt_handover
);

  localparam int unsigned LANES = Cfg.num_lanes;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WORD_GROUPS = LANES / LANES_PER_WORD;
  localparam int unsigned GROUP_W = $clog2(WORD_GROUPS);

  acq_cfg_t cfg;
  logic abort;
  logic job_valid;
  logic job_pop;
  acq_job_t job;
  logic busy;
  logic result_write;
  acq_result_t result;

  logic search_start;
  logic fill_start;
  drn_code_t fill_code;
  logic fill_busy;
  logic code_rd_en;
  logic [CODE_ADDR_W-1:0] code_rd_addr;
  logic [CODE_WORD_W-1:0] code_rd_data;

  logic arm;
  logic [3:0] arm_noncoh;
  logic discard;
  logic lanes_running;
  logic lanes_busy;
  logic wr_valid;
  logic [PART_SLOT_W-1:0] wr_slot;
  logic [GROUP_W-1:0] wr_group;
  logic [WORD_W-1:0] wr_data;
  logic wr_window_end;

  logic desc_push;
  logic desc_push_ready;
  pass_desc_t desc_in;
  logic desc_valid;
  logic desc_ready;
  pass_desc_t desc;
  logic reader_flush;
  logic reader_idle;
  logic block_valid;
  block_info_t block_info;
  logic fft_in_valid;
  logic [BIN_W-1:0] fft_in_pos;
  logic signed [1:0][FFT_W-1:0] fft_in_a;
  logic signed [1:0][FFT_W-1:0] fft_in_b;
  logic fft_out_valid;
  logic fft_out_valid_b;
  logic [BIN_W-1:0] fft_out_pos;
  logic [BIN_W-1:0] fft_out_pos_b;
  logic signed [1:0][FFT_W-1:0] fft_out_a;
  logic signed [1:0][FFT_W-1:0] fft_out_b;

  logic rd_valid;
  logic [LANE_W-1:0] rd_addr;
  logic [BIN_W-1:0] rd_bin;
  logic [CELL_W-1:0] rd_value;
  logic [BIN_W-1:0] rate_bin;
  logic signed [RATE_W-1:0] rate_value;
  logic rate_busy;
  logic ncoh_busy;
  logic cell_valid;
  cell_t [1:0] cells;
  block_info_t cell_info;
  logic cell_block_end;
  logic detect_clear;
  logic det_valid;
  det_result_t det;

  drn_acq_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_req       (reg_req),
      .reg_rsp       (reg_rsp),
      .research_valid(research_valid),
      .research_ready(research_ready),
      .research      (research),
      .chan_gen      (chan_gen),
      .job_valid     (job_valid),
      .job           (job),
      .cfg           (cfg),
      .abort         (abort),
      .busy          (busy),
      .result_write  (result_write),
      .result        (result)
  );

  drn_acq_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .tick            (tick),
      .cfg             (cfg),
      .abort           (abort),
      .job_valid       (job_valid),
      .job_pop         (job_pop),
      .job             (job),
      .cap_req_valid   (cap_req_valid),
      .cap_req_ready   (cap_req_ready),
      .cap_req         (cap_req),
      .cap_abort       (cap_abort),
      .cap_done        (cap_done),
      .cap_rsp         (cap_rsp),
      .replay_req_valid(replay_req_valid),
      .replay_req_ready(replay_req_ready),
      .replay_req      (replay_req),
      .handover_valid  (handover_valid),
      .handover_ready  (handover_ready),
      .handover        (handover),
      .evt_done        (evt_done),
      .evt_handover    (evt_handover),
      .busy            (busy),
      .result_write    (result_write),
      .result          (result),
      .search_start    (search_start),
      .fill_start      (fill_start),
      .fill_code       (fill_code),
      .fill_busy       (fill_busy),
      .arm             (arm),
      .arm_noncoh      (arm_noncoh),
      .discard         (discard),
      .lanes_running   (lanes_running),
      .lanes_busy      (lanes_busy),
      .desc_valid      (desc_push),
      .desc_ready      (desc_push_ready),
      .desc            (desc_in),
      .reader_flush    (reader_flush),
      .reader_idle     (reader_idle),
      .rd_valid        (rd_valid),
      .rd_addr         (rd_addr),
      .rd_bin          (rd_bin),
      .rd_value        (rd_value),
      .rate_bin        (rate_bin),
      .rate_value      (rate_value),
      .ncoh_busy       (ncoh_busy),
      .detect_clear    (detect_clear),
      .det_valid       (det_valid),
      .det             (det)
  );

  drn_acq_code u_code (
      .clk       (clk),
      .rst_n     (rst_n),
      .fill_start(fill_start),
      .code      (fill_code),
      .fill_busy (fill_busy),
      .rd_en     (code_rd_en),
      .rd_addr   (code_rd_addr),
      .rd_data   (code_rd_data)
  );

  drn_acq_lanes #(
      .Cfg(Cfg)
  ) u_lanes (
      .clk          (clk),
      .rst_n        (rst_n),
      .search_start (search_start),
      .arm          (arm),
      .arm_noncoh   (arm_noncoh),
      .discard      (discard),
      .running      (lanes_running),
      .busy         (lanes_busy),
      .partial_shift(cfg.partial_shift),
      .code_rd_en   (code_rd_en),
      .code_rd_addr (code_rd_addr),
      .code_rd_data (code_rd_data),
      .replay_valid (replay_valid),
      .replay_sample(replay_sample),
      .wr_valid     (wr_valid),
      .wr_slot      (wr_slot),
      .wr_group     (wr_group),
      .wr_data      (wr_data),
      .wr_window_end(wr_window_end)
  );

  // pass descriptors wait here while the reader finishes the previous pass
  drn_fifo #(
      .T    (pass_desc_t),
      .DEPTH(2)
  ) u_passes (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (reader_flush || search_start),
      .push_valid(desc_push),
      .push_ready(desc_push_ready),
      .push_data (desc_in),
      .pop_valid (desc_valid),
      .pop_ready (desc_ready),
      .pop_data  (desc),
      // verilator lint_off PINCONNECTEMPTY
      // the occupancy is not needed, push_ready covers it
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  drn_acq_pbuf #(
      .Cfg(Cfg)
  ) u_pbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .search_start (search_start),
      .flush        (reader_flush),
      .drift        (cfg.drift),
      .desc_valid   (desc_valid),
      .desc_ready   (desc_ready),
      .desc         (desc),
      .wr_valid     (wr_valid),
      .wr_slot      (wr_slot),
      .wr_group     (wr_group),
      .wr_data      (wr_data),
      .wr_window_end(wr_window_end),
      .block_valid  (block_valid),
      .block_info   (block_info),
      .fft_valid    (fft_in_valid),
      .fft_pos      (fft_in_pos),
      .fft_a        (fft_in_a),
      .fft_b        (fft_in_b),
      .idle         (reader_idle)
  );

  // two FFTs in lockstep on lanes 2i and 2i + 1
  drn_acq_fft u_fft_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fft_in_valid),
      .in_pos   (fft_in_pos),
      .in_data  (fft_in_a),
      .out_valid(fft_out_valid),
      .out_pos  (fft_out_pos),
      .out_data (fft_out_a)
  );

  drn_acq_fft u_fft_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fft_in_valid),
      .in_pos   (fft_in_pos),
      .in_data  (fft_in_b),
      .out_valid(fft_out_valid_b),
      .out_pos  (fft_out_pos_b),
      .out_data (fft_out_b)
  );

  drn_acq_ncoh #(
      .Cfg(Cfg)
  ) u_ncoh (
      .clk           (clk),
      .rst_n         (rst_n),
      .search_start  (search_start),
      .power_shift   (cfg.power_shift),
      .block_valid   (block_valid),
      .block_info    (block_info),
      .fft_valid     (fft_out_valid),
      .fft_pos       (fft_out_pos),
      .fft_a         (fft_out_a),
      .fft_b         (fft_out_b),
      .rd_valid      (rd_valid),
      .rd_addr       (rd_addr),
      .rd_bin        (rd_bin),
      .rd_value      (rd_value),
      .rate_load     (cap_req_valid && cap_req_ready),
      .rate_offset   (cap_req.nco_offset),
      .rate_bin      (rate_bin),
      .rate_value    (rate_value),
      .rate_busy     (rate_busy),
      .cell_valid    (cell_valid),
      .cells         (cells),
      .cell_info     (cell_info),
      .cell_block_end(cell_block_end),
      .busy          (ncoh_busy)
  );

  drn_acq_detect #(
      .Cfg(Cfg)
  ) u_detect (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (detect_clear),
      .cell_valid    (cell_valid),
      .cells         (cells),
      .cell_info     (cell_info),
      .cell_block_end(cell_block_end),
      .result_valid  (det_valid),
      .result        (det)
  );

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_fft_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_out_valid == fft_out_valid_b && (!fft_out_valid || fft_out_pos == fft_out_pos_b))
  else $error("drn_acq: FFTs out of step");
  a_job_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop == (job_valid && !busy))
  else $error("drn_acq: request taken other than by an idle sequencer");
  a_rates_before_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid |-> !rate_busy)
  else $error("drn_acq: transform block while the bin rates are computed");
  a_desc_queue :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_push_ready)
  else $error("drn_acq: pass descriptor queue overflow");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
