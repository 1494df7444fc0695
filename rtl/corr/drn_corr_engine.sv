module drn_corr_engine
  import drn_pkg::*;
  import drn_corr_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 3,
    parameter int unsigned ENGINE = 0,
    localparam int unsigned SLOTS = SLOTS_PER_ENGINE
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  drn_tick_t                         tick,
    input  drn_sample_t      [NUM_INPUTS-1:0] samples,
    input  logic                              noise,
    input  logic                              epoch_hit,
    input  logic             [     SLOTS-1:0] carrier_sense,
    input  logic                              mbox_write,
    input  logic             [    SLOT_W-1:0] mbox_slot,
    input  drn_mbox_t                         mbox,
    output logic             [     SLOTS-1:0] mbox_empty,
    output logic                              ack_valid,
    input  logic                              ack_pop,
    output drn_mbox_ack_t                     ack,
    output logic                              dump_valid,
    input  logic                              dump_pop,
    output drn_dump_t                         dump,
    input  logic                              meas_read,
    input  logic             [    SLOT_W-1:0] meas_slot,
    output drn_corr_meas_t                    meas_data,
    output logic                              meas_done,
    output drn_corr_status_t [     SLOTS-1:0] status,
    output logic                              evt_late,
    output logic                              evt_discard,
    output logic                              evt_dump_drop
);

  localparam int unsigned LAST_STAGE = SLOTS - 1;
  localparam logic [CHANNEL_W-1:0] BASE_CHANNEL = CHANNEL_W'(ENGINE * SLOTS);

  // sample latch and slot sweep
  drn_sample_t [NUM_INPUTS-1:0] sample_q;
  logic [COUNT_W-1:0] count_q;
  logic noise_q;
  logic epoch_hit_q;
  logic sweep_active;
  logic [SLOT_W-1:0] sweep_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b0;
      sweep_slot   <= '0;
    end else if (tick.valid) begin
      sweep_active <= 1'b1;
      sweep_slot   <= '0;
    end else if (sweep_active) begin
      if (sweep_slot == SLOT_W'(SLOTS - 1)) begin
        sweep_active <= 1'b0;
        sweep_slot   <= '0;
      end else begin
        sweep_slot <= sweep_slot + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tick.valid) begin
      sample_q    <= samples;
      count_q     <= tick.count;
      noise_q     <= noise;
      epoch_hit_q <= epoch_hit;
    end
  end

  // pipeline registers
  drn_corr_work_t                stage0;
  drn_corr_work_t [         3:1] nco_stage_d;
  drn_corr_work_t [         8:4] accum_stage_d;
  drn_corr_work_t [LAST_STAGE:1] stage_q;
  logic           [LAST_STAGE:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST_STAGE-1:1], sweep_active};
    end
  end

  always_ff @(posedge clk) begin
    stage_q <= {accum_stage_d, nco_stage_d, stage0};
  end

  // slot context register file
  logic [SLOTS-1:0] ctx_valid;
  logic ctx_write;
  logic [SLOT_W-1:0] ctx_write_slot;
  drn_corr_nco_t nco_rdata;
  drn_corr_acc_t acc_rdata;

  assign ctx_write = valid_q[LAST_STAGE];
  assign ctx_write_slot = stage_q[LAST_STAGE].slot;

  drn_ram_1r1w #(
      .T    (drn_corr_nco_t),
      .DEPTH(SLOTS)
  ) u_nco_ctx (
      .clk  (clk),
      .we   (ctx_write),
      .waddr(ctx_write_slot),
      .wdata(stage_q[LAST_STAGE].nco),
      .re   (sweep_active),
      .raddr(sweep_slot),
      .rdata(nco_rdata)
  );

  drn_ram_1r1w #(
      .T    (drn_corr_acc_t),
      .DEPTH(SLOTS)
  ) u_acc_ctx (
      .clk  (clk),
      .we   (ctx_write),
      .waddr(ctx_write_slot),
      .wdata(stage_q[LAST_STAGE].acc),
      .re   (sweep_active),
      .raddr(sweep_slot),
      .rdata(acc_rdata)
  );

  // contents are unknown until a slot is first written back after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid <= '0;
    end else if (ctx_write) begin
      ctx_valid[ctx_write_slot] <= 1'b1;
    end
  end

  // mailboxes
  drn_mbox_t mbox_read_data;
  drn_corr_ack_t ack_push_data;
  logic mbox_read;
  logic ack_push;

  drn_corr_mbox u_mbox (
      .clk          (clk),
      .rst_n        (rst_n),
      .write        (mbox_write),
      .write_slot   (mbox_slot),
      .write_data   (mbox),
      .empty        (mbox_empty),
      .visit        (sweep_active),
      .visit_slot   (sweep_slot),
      .read         (mbox_read),
      .read_data    (mbox_read_data),
      .ack_push     (ack_push),
      .ack_push_data(ack_push_data),
      .ack_valid    (ack_valid),
      .ack_pop      (ack_pop),
      .ack          (ack)
  );

  // stage 0, context and mailbox read
  always_comb begin
    stage0 = '0;
    stage0.slot = sweep_slot;
    stage0.samples[NUM_INPUTS-1:0] = sample_q;
    stage0.count = count_q;
    stage0.noise = noise_q;
    stage0.epoch_hit = epoch_hit_q;
    stage0.cmd_valid = mbox_read;
    stage0.cmd = mbox_read_data;
    stage0.ctx_valid = ctx_valid[sweep_slot];
  end

  // stages 1 to 3, commands, oscillators and code
  drn_corr_nco #(
      .NUM_INPUTS  (NUM_INPUTS),
      .BASE_CHANNEL(BASE_CHANNEL)
  ) u_nco (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid        (valid_q[3:2]),
      .stage_q      (stage_q[3:1]),
      .nco_rdata    (nco_rdata),
      .acc_rdata    (acc_rdata),
      .stage_d      (nco_stage_d),
      .ack_push     (ack_push),
      .ack_push_data(ack_push_data),
      .evt_late     (evt_late),
      .evt_discard  (evt_discard)
  );

  // stages 4 to 8, wipe-off, accumulators and dumps
  drn_corr_accum #(
      .BASE_CHANNEL(BASE_CHANNEL)
  ) u_accum (
      .clk             (clk),
      .rst_n           (rst_n),
      .mult_i          (stage_q[2].sample.i),
      .mult_q          (stage_q[2].sample.q),
      .mult_cosine     (stage_q[2].cosine),
      .mult_sine       (stage_q[2].sine),
      .dump_stage_valid(valid_q[7]),
      .stage_q         (stage_q[8:4]),
      .stage_d         (accum_stage_d),
      .dump_valid      (dump_valid),
      .dump_pop        (dump_pop),
      .dump            (dump),
      .evt_dump_drop   (evt_dump_drop)
  );

  // stage 8, measurement latch
  drn_corr_meas u_meas (
      .clk          (clk),
      .rst_n        (rst_n),
      .stage_valid  (valid_q[8]),
      .carrier_sense(carrier_sense),
      .stage        (stage_q[8]),
      .read         (meas_read),
      .read_slot    (meas_slot),
      .read_data    (meas_data),
      .done         (meas_done)
  );

  // stage 9, write back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
    end else if (ctx_write) begin
      status[ctx_write_slot] <= '{
          state: stage_q[LAST_STAGE].nco.state,
          gen: stage_q[LAST_STAGE].nco.gen,
          epoch: stage_q[LAST_STAGE].nco.epoch
      };
    end
  end

`ifndef SYNTHESIS
  // schedule reference counted from the tick, independent of the sweep
  localparam logic [3:0] CHECK_IDLE = 4'hF;
  logic [3:0] check_since;
  logic [LAST_STAGE:1] check_valid;
  logic [LAST_STAGE:1][SLOT_W-1:0] check_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_since <= CHECK_IDLE;
      check_valid <= '0;
    end else begin
      if (tick.valid) begin
        check_since <= '0;
      end else if (check_since != CHECK_IDLE) begin
        check_since <= check_since + 1'b1;
      end
      check_valid <= {check_valid[LAST_STAGE-1:1], check_since < 4'(SLOTS)};
    end
  end

  always_ff @(posedge clk) begin
    check_slot <= {check_slot[LAST_STAGE-1:1], SLOT_W'(check_since)};
  end

  a_tick_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tick.valid |-> check_since >= 4'(SLOTS - 1))
  else $error("drn_corr_engine: ticks closer than one sample period");

  a_ctx_read_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active == (check_since < 4'(SLOTS)) && (!sweep_active || sweep_slot == SLOT_W'(check_since)))
  else $error("drn_corr_engine: context read outside the slot's read stage");

  a_ctx_write_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_write == check_valid[LAST_STAGE] && (!ctx_write || ctx_write_slot == check_slot[LAST_STAGE]))
  else $error("drn_corr_engine: context written outside the slot's write stage");
`endif

endmodule
