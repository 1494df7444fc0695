module drn_fsync
  import drn_pkg::*;
  import drn_fsync_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic sym_valid,
    // verilator lint_off UNUSEDSIGNAL
    // lock state is not used for frame sync
    input drn_symbol_t sym,
    // verilator lint_on UNUSEDSIGNAL
    input logic init_valid,
    input drn_chan_init_t init,
    input logic result_valid,
    input drn_frame_result_t result,
    output logic job_valid,
    input logic job_ready,
    output drn_job_t job,
    input logic cw_rd_valid,
    input drn_cw_rd_req_t cw_rd,
    output logic cw_rsp_valid,
    output drn_cw_rd_rsp_t cw_rsp,
    output logic slip_valid,
    output drn_slip_t slip,
    input drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_sync,
    output logic evt_slip
);

  localparam int unsigned NUM_CHANNELS = Cfg.num_channels;
  localparam int unsigned SYM_DEPTH = 8;
  localparam int unsigned INIT_DEPTH = 4;
  localparam int unsigned RESULT_DEPTH = 4;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned MAG_W = ACC_W + 1;
  localparam logic [SHIFT_W-1:0] MAX_SHIFT = SHIFT_W'(ACC_W - 1);
  localparam logic [SHIFT_W-1:0] SHIFT_RESET = SHIFT_W'(10);
  localparam logic [MISS_W-1:0] MISS_LIMIT_RESET = MISS_W'(3);
  localparam logic [MISS_W-1:0] FAIL_LIMIT_RESET = MISS_W'(3);
  localparam int unsigned SOFT_MAX = 31;

  // register map
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_SOFT_SHIFT = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_LIMITS = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_SYNC_COUNT = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_SLIP_COUNT = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_MISS_LOSS_COUNT = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_FAIL_LOSS_COUNT = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] REG_INVALID_COUNT = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_JOB_DROP_COUNT = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_STALE_COUNT = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_CHAN_STATE = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'hD7A0_0000 | 32'(REGION_FSYNC);
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  typedef enum int unsigned {
    CNT_SYNC,
    CNT_SLIP,
    CNT_MISS_LOSS,
    CNT_FAIL_LOSS,
    CNT_INVALID,
    CNT_JOB_DROP,
    CNT_STALE,
    NUM_COUNTERS
  } counter_e;

  logic [SHIFT_W-1:0] soft_shift;
  logic [MISS_W-1:0] miss_limit;
  logic [MISS_W-1:0] fail_limit;

  // soft symbol magnitude
  logic in_valid;
  logic [CHANNEL_W-1:0] in_channel;
  logic [GEN_W-1:0] in_gen;
  logic [COUNT_W-1:0] in_epoch;
  logic in_negative;
  logic [MAG_W-1:0] in_magnitude;
  logic [SHIFT_W-1:0] in_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= sym_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_valid) begin
      in_channel <= sym.channel;
      in_gen <= sym.gen;
      in_epoch <= sym.epoch_count;
      in_negative <= sym.prompt < 0;
      in_magnitude <= (sym.prompt < 0) ? MAG_W'(-MAG_W'(sym.prompt)) : MAG_W'(sym.prompt);
      in_shift <= soft_shift;
    end
  end

  // round half away from zero and saturate
  logic [MAG_W-1:0] shifted;
  logic [MAG_W-1:0] rounded;
  logic [SOFT_W-2:0] clipped;
  soft_symbol_t scaled;

  always_comb begin
    if (in_shift == '0) begin
      shifted = '0;
      rounded = in_magnitude;
    end else begin
      shifted = in_magnitude >> (in_shift - 1'b1);
      rounded = (shifted + 1'b1) >> 1;
    end
    clipped = (rounded > MAG_W'(SOFT_MAX)) ? (SOFT_W - 1)'(SOFT_MAX) : rounded[SOFT_W-2:0];
    scaled.channel = in_channel;
    scaled.gen = in_gen;
    scaled.epoch = in_epoch;
    scaled.value = in_negative ? -SOFT_W'(clipped) : SOFT_W'(clipped);
  end

  // input FIFOs
  // verilator lint_off PINCONNECTEMPTY
  // fill levels of these FIFOs are not needed
  logic sym_push_ready;
  logic sym_head_valid;
  soft_symbol_t sym_head;
  logic sym_pop;
  logic init_push_ready;
  logic init_head_valid;
  drn_chan_init_t init_head;
  logic init_pop;
  logic result_known;
  logic result_push_ready;
  logic result_head_valid;
  drn_frame_result_t result_head;
  logic result_pop;

  drn_fifo #(
      .T    (soft_symbol_t),
      .DEPTH(SYM_DEPTH)
  ) u_sym_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(in_valid),
      .push_ready(sym_push_ready),
      .push_data (scaled),
      .pop_valid (sym_head_valid),
      .pop_ready (sym_pop),
      .pop_data  (sym_head),
      .count     ()
  );

  drn_fifo #(
      .T    (drn_chan_init_t),
      .DEPTH(INIT_DEPTH)
  ) u_init_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(init_valid),
      .push_ready(init_push_ready),
      .push_data (init),
      .pop_valid (init_head_valid),
      .pop_ready (init_pop),
      .pop_data  (init_head),
      .count     ()
  );

  // results of channels that do not exist are ignored
  assign result_known = result_valid && result.channel < CHANNEL_W'(NUM_CHANNELS);

  drn_fifo #(
      .T    (drn_frame_result_t),
      .DEPTH(RESULT_DEPTH)
  ) u_result_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(result_known),
      .push_ready(result_push_ready),
      .push_data (result),
      .pop_valid (result_head_valid),
      .pop_ready (result_pop),
      .pop_data  (result_head),
      .count     ()
  );

  // verilator lint_on PINCONNECTEMPTY

  // channel pipeline
  logic view_req;
  logic [CHANNEL_W-1:0] view_channel;
  logic view_done;
  chan_view_t view;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic queue_push;
  ring_entry_t queue_entry;
  logic job_update;
  logic job_set;
  logic [CHANNEL_W-1:0] job_channel;
  logic [FRAME_SEQ_W-1:0] job_seq;
  logic [NUM_COUNTERS-1:0] count_event;

  drn_fsync_chan #(
      .Cfg        (Cfg),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_chan (
      .clk              (clk),
      .rst_n            (rst_n),
      .miss_limit       (miss_limit),
      .fail_limit       (fail_limit),
      .sym_head_valid   (sym_head_valid),
      .sym_head         (sym_head),
      .sym_pop          (sym_pop),
      .init_head_valid  (init_head_valid),
      .init_head        (init_head),
      .init_pop         (init_pop),
      .result_head_valid(result_head_valid),
      .result_head      (result_head),
      .result_pop       (result_pop),
      .view_req         (view_req),
      .view_channel     (view_channel),
      .view_done        (view_done),
      .view             (view),
      .queue_count      (queue_count),
      .queue_push       (queue_push),
      .queue_entry      (queue_entry),
      .job_update       (job_update),
      .job_set          (job_set),
      .job_channel      (job_channel),
      .job_seq          (job_seq),
      .slip_valid       (slip_valid),
      .slip             (slip),
      .evt_sync         (evt_sync),
      .evt_slip         (evt_slip),
      .count_sync       (count_event[CNT_SYNC]),
      .count_slip       (count_event[CNT_SLIP]),
      .count_miss_loss  (count_event[CNT_MISS_LOSS]),
      .count_fail_loss  (count_event[CNT_FAIL_LOSS]),
      .count_stale      (count_event[CNT_STALE])
  );

  // ring writes and jobs in order
  logic queue_head_valid;
  ring_entry_t queue_head;
  logic queue_pop;
  logic write_valid;
  ring_entry_t write_head;
  logic write_pop;
  logic wr_ready;
  logic job_push_ready;
  logic job_push;
  logic queue_push_ready;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;

  drn_fifo #(
      .T    (ring_entry_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data (queue_entry),
      .pop_valid (queue_head_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // the ring address fans out to many macros, so it comes from flops
  drn_skid #(
      .T(ring_entry_t)
  ) u_write_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_head_valid),
      .in_ready (queue_pop),
      .in_data  (queue_head),
      .out_valid(write_valid),
      .out_ready(write_pop),
      .out_data (write_head)
  );

  assign write_pop = write_valid && (!write_head.write || wr_ready);
  assign job_push = write_pop && write_head.job_valid;
  assign count_event[CNT_JOB_DROP] = job_push && !job_push_ready;

  drn_fifo #(
      .T    (drn_job_t),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(job_push),
      .push_ready(job_push_ready),
      .push_data (write_head.job),
      .pop_valid (job_valid),
      .pop_ready (job_ready),
      .pop_data  (job),
      .count     (job_count)
  );

  drn_fsync_ring #(
      .Cfg(Cfg)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .cw_rd_valid (cw_rd_valid),
      .cw_rd       (cw_rd),
      .cw_rsp_valid(cw_rsp_valid),
      .cw_rsp      (cw_rsp),
      .invalid_read(count_event[CNT_INVALID]),
      .wr_valid    (write_valid && write_head.write),
      .wr_ready    (wr_ready),
      .wr_channel  (write_head.channel),
      .wr_word     (write_head.word),
      .wr_data     (write_head.data),
      .job_update  (job_update),
      .job_set     (job_set),
      .job_channel (job_channel),
      .job_seq     (job_seq)
  );

  // registers
  logic [NUM_COUNTERS-1:0][31:0] counters;
  logic [NUM_COUNTERS-1:0] counter_clear;
  logic reg_busy;
  logic reg_start;
  logic reg_is_chan;
  logic [REG_ADDR_W-1:0] chan_offset;
  logic reg_write_ok;
  logic [31:0] reg_rdata;
  logic reg_error;
  logic [2:0] counter_index;

  assign reg_start = reg_req.valid && !reg_busy;
  assign counter_index = 3'((reg_req.addr - REG_SYNC_COUNT) >> 2);
  assign chan_offset = reg_req.addr - REG_CHAN_STATE;
  assign reg_is_chan = reg_req.addr >= REG_CHAN_STATE
      && reg_req.addr < REG_CHAN_STATE + REG_ADDR_W'(4 * NUM_CHANNELS)
      && reg_req.addr[1:0] == 2'b00;

  always_comb begin
    reg_rdata = '0;
    reg_error = 1'b0;
    reg_write_ok = 1'b0;
    counter_clear = '0;
    unique case (reg_req.addr)
      REG_ID: begin
        reg_rdata = ID_VALUE;
        reg_error = reg_req.write;
      end
      REG_VERSION: begin
        reg_rdata = VERSION_VALUE;
        reg_error = reg_req.write;
      end
      REG_SOFT_SHIFT: begin
        reg_rdata = 32'(soft_shift);
        reg_error = reg_req.write && reg_req.wdata > 32'(MAX_SHIFT);
        reg_write_ok = reg_req.write && !reg_error;
      end
      REG_LIMITS: begin
        reg_rdata = {20'd0, fail_limit, 4'd0, miss_limit};
        reg_write_ok = reg_req.write;
      end
      REG_SYNC_COUNT, REG_SLIP_COUNT, REG_MISS_LOSS_COUNT, REG_FAIL_LOSS_COUNT, REG_INVALID_COUNT,
          REG_JOB_DROP_COUNT, REG_STALE_COUNT: begin
        reg_rdata = counters[counter_index];
        if (reg_req.write) begin
          counter_clear[counter_index] = reg_start;
        end
      end
      default: begin
        reg_error = !reg_is_chan || reg_req.write;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_shift <= SHIFT_RESET;
      miss_limit <= MISS_LIMIT_RESET;
      fail_limit <= FAIL_LIMIT_RESET;
    end else if (reg_start && reg_write_ok) begin
      if (reg_req.addr == REG_SOFT_SHIFT) begin
        soft_shift <= reg_req.wdata[SHIFT_W-1:0];
      end else begin
        miss_limit <= reg_req.wdata[MISS_W-1:0];
        fail_limit <= reg_req.wdata[8+:MISS_W];
      end
    end
  end

  // channel-state reads go through the state pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_busy <= 1'b0;
      view_req <= 1'b0;
      view_channel <= '0;
      reg_rsp <= '0;
    end else begin
      reg_rsp <= '0;
      if (reg_rsp.ready) begin
        reg_busy <= 1'b0;
      end
      if (reg_start) begin
        reg_busy <= 1'b1;
        if (reg_is_chan && !reg_req.write) begin
          view_req <= 1'b1;
          view_channel <= CHANNEL_W'(chan_offset >> 2);
        end else begin
          reg_rsp.ready <= 1'b1;
          reg_rsp.error <= reg_error;
          reg_rsp.rdata <= reg_error ? '0 : reg_rdata;
        end
      end
      if (view_done) begin
        view_req <= 1'b0;
        reg_rsp.ready <= 1'b1;
        reg_rsp.rdata <= {
          6'd0,
          view.position,
          view.failed,
          view.missed,
          1'b0,
          view.candidates,
          view.excluded,
          view.polarity,
          view.synced,
          view.started
        };
      end
    end
  end

  // events are registered before the increment, so a clear drops the increment of its own cycle and
  // an event of that cycle still counts
  logic [NUM_COUNTERS-1:0] count_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_pending <= '0;
    end else begin
      count_pending <= count_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
        if (counter_clear[k]) begin
          counters[k] <= '0;
        end else if (count_pending[k]) begin
          counters[k] <= counters[k] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_sym_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> sym_push_ready)
  else $error("drn_fsync: symbol FIFO overflow");
  a_init_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) init_valid |-> init_push_ready)
  else $error("drn_fsync: start FIFO overflow");
  a_result_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) result_known |-> result_push_ready)
  else $error("drn_fsync: result FIFO overflow");
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_push_ready)
  else $error("drn_fsync: ring queue overflow");
  a_job_count :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_count != '0)
  else $error("drn_fsync: job FIFO count");
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ))
  else $error("drn_fsync: job changed while stalled");
  a_rsp_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |-> reg_req.valid && reg_busy)
  else $error("drn_fsync: register answer without a request");
  a_rsp_single :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |=> !reg_rsp.ready)
  else $error("drn_fsync: register answer longer than one cycle");
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_clear_check
    a_event_after_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        counter_clear[index] && count_event[index] ##1 !counter_clear[index] |=> counters[index] != '0)
    else $error("drn_fsync: event in the cycle of a clear not counted");
  end
  a_view_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n) view_done |-> view_req)
  else $error("drn_fsync: channel view without a request");
`endif

endmodule
