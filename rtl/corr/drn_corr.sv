module drn_corr
  import drn_pkg::*;
  import drn_corr_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  drn_tick_t                            tick,
    input  drn_sample_t   [  Cfg.num_inputs-1:0] samples,
    input  drn_epoch_t                           epoch,
    input  logic          [Cfg.num_channels-1:0] carrier_sense,
    input  logic                                 mbox_valid,
    input  drn_mbox_t                            mbox,
    output logic          [Cfg.num_channels-1:0] mbox_empty,
    output logic                                 mbox_ack_valid,
    output drn_mbox_ack_t                        mbox_ack,
    output logic                                 dump_valid,
    input  logic                                 dump_ready,
    output drn_dump_t                            dump,
    output logic                                 meas_valid,
    input  logic                                 meas_ready,
    output drn_meas_t                            meas,
    input  drn_reg_req_t                         reg_req,
    output drn_reg_rsp_t                         reg_rsp
);

  localparam int unsigned NUM_INPUTS = Cfg.num_inputs;
  localparam int unsigned NUM_ENGINES = Cfg.num_engines;
  localparam int unsigned NUM_CHANNELS = Cfg.num_channels;
  localparam int unsigned SLOTS = SLOTS_PER_ENGINE;
  localparam int unsigned ENGINE_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam int unsigned MEAS_QUEUE = 2;

  // ports open one cycle after reset
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // noise sequence, x^23 + x^18 + 1, one step per sample
  logic [NOISE_W-1:0] noise_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_state <= '1;
    end else if (tick.valid) begin
      noise_state <= {noise_state[NOISE_W-2:0], noise_state[22] ^ noise_state[17]};
    end
  end

  // measurement epoch schedule, two announcements held in order of arrival
  logic epoch_first_valid;
  logic epoch_second_valid;
  logic [COUNT_W-1:0] epoch_first_count;
  logic [COUNT_W-1:0] epoch_second_count;
  logic signed [COUNT_W-1:0] epoch_first_offset;
  logic signed [COUNT_W-1:0] epoch_second_offset;
  logic epoch_hit;
  logic epoch_drop;
  logic epoch_take;
  logic epoch_to_first;
  logic [COUNT_W-1:0] latch_count;
  logic signed [COUNT_W-1:0] latch_offset;
  logic [1:0] latch_outstanding;
  logic latch_done;

  assign epoch_hit = tick.valid && epoch_first_valid && tick.count == epoch_first_count;

  // the hit frees the first place in the cycle it happens
  assign epoch_drop = epoch.valid && epoch_second_valid && !epoch_hit;
  assign epoch_take = epoch.valid && !epoch_drop;
  assign epoch_to_first = epoch_take && (epoch_hit ? !epoch_second_valid : !epoch_first_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_first_valid  <= 1'b0;
      epoch_second_valid <= 1'b0;
      latch_outstanding  <= '0;
    end else begin
      if (epoch_hit) begin
        epoch_first_valid  <= epoch_second_valid || epoch_take;
        epoch_second_valid <= epoch_second_valid && epoch_take;
      end else begin
        epoch_first_valid  <= epoch_first_valid || epoch_take;
        epoch_second_valid <= epoch_second_valid || (epoch_take && epoch_first_valid);
      end
      latch_outstanding <= latch_outstanding + 2'(epoch_hit) - 2'(latch_done);
    end
  end

  always_ff @(posedge clk) begin
    if (epoch_hit) begin
      epoch_first_count  <= epoch_second_count;
      epoch_first_offset <= epoch_second_offset;
    end
    if (epoch_to_first) begin
      epoch_first_count  <= epoch.count;
      epoch_first_offset <= epoch.offset;
    end
    if (epoch_take && !epoch_to_first) begin
      epoch_second_count  <= epoch.count;
      epoch_second_offset <= epoch.offset;
    end
    if (epoch_hit) begin
      latch_count  <= epoch_first_count;
      latch_offset <= epoch_first_offset;
    end
  end

  // engines
  logic [NUM_ENGINES-1:0] engine_mbox_write;
  logic [SLOT_W-1:0] mbox_slot;
  logic [NUM_ENGINES-1:0][SLOTS-1:0] engine_mbox_empty;
  logic [NUM_ENGINES-1:0] engine_ack_valid;
  logic [NUM_ENGINES-1:0] engine_ack_pop;
  drn_mbox_ack_t [NUM_ENGINES-1:0] engine_ack;
  logic [NUM_ENGINES-1:0] engine_dump_valid;
  logic [NUM_ENGINES-1:0] engine_dump_pop;
  drn_dump_t [NUM_ENGINES-1:0] engine_dump;
  logic [NUM_ENGINES-1:0] engine_meas_read;
  logic [SLOT_W-1:0] meas_slot;
  drn_corr_meas_t [NUM_ENGINES-1:0] engine_meas;
  logic [NUM_ENGINES-1:0] engine_meas_done;
  drn_corr_status_t [NUM_ENGINES-1:0][SLOTS-1:0] engine_status;
  logic [NUM_ENGINES-1:0] engine_late;
  logic [NUM_ENGINES-1:0] engine_discard;
  logic [NUM_ENGINES-1:0] engine_dump_drop;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    drn_corr_engine #(
        .NUM_INPUTS(NUM_INPUTS),
        .ENGINE    (engine)
    ) u_engine (
        .clk          (clk),
        .rst_n        (rst_n),
        .tick         (tick),
        .samples      (samples),
        .noise        (noise_state[NOISE_W-1]),
        .epoch_hit    (epoch_hit),
        .carrier_sense(carrier_sense[engine*SLOTS+:SLOTS]),
        .mbox_write   (engine_mbox_write[engine]),
        .mbox_slot    (mbox_slot),
        .mbox         (mbox),
        .mbox_empty   (engine_mbox_empty[engine]),
        .ack_valid    (engine_ack_valid[engine]),
        .ack_pop      (engine_ack_pop[engine]),
        .ack          (engine_ack[engine]),
        .dump_valid   (engine_dump_valid[engine]),
        .dump_pop     (engine_dump_pop[engine]),
        .dump         (engine_dump[engine]),
        .meas_read    (engine_meas_read[engine]),
        .meas_slot    (meas_slot),
        .meas_data    (engine_meas[engine]),
        .meas_done    (engine_meas_done[engine]),
        .status       (engine_status[engine]),
        .evt_late     (engine_late[engine]),
        .evt_discard  (engine_discard[engine]),
        .evt_dump_drop(engine_dump_drop[engine])
    );
  end

  assign latch_done = engine_meas_done[0];

  // mailbox routing
  logic [ENGINE_W-1:0] mbox_engine;
  logic mbox_in_range;
  logic mbox_accept;
  logic bad_channel;

  always_comb begin
    mbox_engine = '0;
    mbox_slot   = SLOT_W'(mbox.channel);
    for (int unsigned engine = 0; engine < NUM_ENGINES; engine++) begin
      if (mbox.channel >= CHANNEL_W'(engine * SLOTS)) begin
        mbox_engine = ENGINE_W'(engine);
        mbox_slot   = SLOT_W'(mbox.channel - CHANNEL_W'(engine * SLOTS));
      end
    end
  end

  // the writer selects its channel's flag from mbox_empty, and the same flag decides the write here
  assign mbox_in_range = mbox.channel < CHANNEL_W'(NUM_CHANNELS);
  assign mbox_accept = mbox_valid &&
      (mbox_in_range ? engine_mbox_empty[mbox_engine][mbox_slot] : running);

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_mbox_empty
    assign mbox_empty[channel] = engine_mbox_empty[channel/SLOTS][channel%SLOTS];
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_mbox_write
    assign engine_mbox_write[engine] = mbox_accept && mbox_in_range &&
        mbox_engine == ENGINE_W'(engine);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_channel <= 1'b0;
    end else begin
      bad_channel <= mbox_accept && !mbox_in_range;
    end
  end

  // acknowledges, one per cycle
  logic [NUM_ENGINES-1:0] ack_grant;
  logic [ENGINE_W-1:0] ack_grant_index;
  logic ack_grant_valid;

  drn_rr_arb #(
      .N(NUM_ENGINES)
  ) u_ack_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (engine_ack_valid),
      .advance    (1'b1),
      .grant      (ack_grant),
      .grant_index(ack_grant_index),
      .grant_valid(ack_grant_valid)
  );

  assign engine_ack_pop = ack_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbox_ack_valid <= 1'b0;
    end else begin
      mbox_ack_valid <= ack_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ack_grant_valid) begin
      mbox_ack <= engine_ack[ack_grant_index];
    end
  end

  // dump arbitration and output register
  logic [NUM_ENGINES-1:0] dump_grant;
  logic [ENGINE_W-1:0] dump_grant_index;
  logic dump_grant_valid;
  logic dump_load;

  assign dump_load = dump_grant_valid && (!dump_valid || dump_ready);

  drn_rr_arb #(
      .N(NUM_ENGINES)
  ) u_dump_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (engine_dump_valid),
      .advance    (dump_load),
      .grant      (dump_grant),
      .grant_index(dump_grant_index),
      .grant_valid(dump_grant_valid)
  );

  assign engine_dump_pop = dump_load ? dump_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_valid <= 1'b0;
    end else if (dump_load) begin
      dump_valid <= 1'b1;
    end else if (dump_ready) begin
      dump_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dump_load) begin
      dump <= engine_dump[dump_grant_index];
    end
  end

  // measurement stream
  logic stream_active;
  logic [ENGINE_W-1:0] stream_engine;
  logic [SLOT_W-1:0] stream_slot;
  logic [CHANNEL_W-1:0] stream_channel;
  logic [COUNT_W-1:0] stream_count;
  logic signed [COUNT_W-1:0] stream_offset;
  logic stream_issue;
  logic stream_start;
  logic stream_skip;
  logic stream_last;
  logic inflight;
  logic [ENGINE_W-1:0] inflight_engine;
  logic [CHANNEL_W-1:0] inflight_channel;
  logic meas_push_ready;
  drn_meas_t meas_push_data;
  logic [$clog2(MEAS_QUEUE+1)-1:0] meas_queue_count;
  logic [CHANNEL_W:0] meas_drop;

  // an epoch overtaken by a later latch is dropped whole
  assign stream_start = latch_done && latch_outstanding == 2'd1 && !epoch_hit;
  assign stream_skip = latch_done && !stream_start;
  assign stream_last = stream_channel == CHANNEL_W'(NUM_CHANNELS - 1);
  assign stream_issue = stream_active && !epoch_hit &&
      (32'(meas_queue_count) + 32'(inflight)) < MEAS_QUEUE;
  assign meas_slot = stream_slot;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_meas_read
    assign engine_meas_read[engine] = stream_issue && stream_engine == ENGINE_W'(engine);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_active <= 1'b0;
      stream_engine <= '0;
      stream_slot <= '0;
      stream_channel <= '0;
      inflight <= 1'b0;
      meas_drop <= '0;
    end else begin
      inflight <= stream_issue;
      meas_drop <= (stream_skip ? (CHANNEL_W + 1)'(NUM_CHANNELS) : '0) +
          ((epoch_hit && stream_active) ? (CHANNEL_W + 1)'(NUM_CHANNELS) - {1'b0, stream_channel} : '0) +
          (epoch_drop ? (CHANNEL_W + 1)'(NUM_CHANNELS) : '0);
      if (stream_start) begin
        stream_active <= 1'b1;
        stream_engine <= '0;
        stream_slot <= '0;
        stream_channel <= '0;
      end else if (epoch_hit && stream_active) begin
        stream_active <= 1'b0;
      end else if (stream_issue) begin
        stream_active  <= !stream_last;
        stream_channel <= stream_channel + 1'b1;
        if (stream_slot == SLOT_W'(SLOTS - 1)) begin
          stream_slot   <= '0;
          stream_engine <= stream_engine + 1'b1;
        end else begin
          stream_slot <= stream_slot + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stream_start) begin
      stream_count  <= latch_count;
      stream_offset <= latch_offset;
    end
    if (stream_issue) begin
      inflight_engine  <= stream_engine;
      inflight_channel <= stream_channel;
    end
  end

  always_comb begin
    meas_push_data = '0;
    meas_push_data.channel = inflight_channel;
    meas_push_data.gen = engine_meas[inflight_engine].gen;
    meas_push_data.active = engine_meas[inflight_engine].active;
    meas_push_data.last = inflight_channel == CHANNEL_W'(NUM_CHANNELS - 1);
    meas_push_data.count = stream_count;
    meas_push_data.offset = stream_offset;
    meas_push_data.epoch = engine_meas[inflight_engine].epoch;
    meas_push_data.chip = engine_meas[inflight_engine].chip;
    meas_push_data.code_fraction = engine_meas[inflight_engine].code_fraction;
    meas_push_data.carrier_cycles = engine_meas[inflight_engine].carrier_cycles;
    meas_push_data.carrier_fraction = engine_meas[inflight_engine].carrier_fraction;
    meas_push_data.carrier_word = engine_meas[inflight_engine].carrier_word;
    meas_push_data.cn0 = engine_meas[inflight_engine].cn0;
    meas_push_data.lock = engine_meas[inflight_engine].lock;
  end

  drn_fifo #(
      .T    (drn_meas_t),
      .DEPTH(MEAS_QUEUE)
  ) u_meas_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(inflight),
      .push_ready(meas_push_ready),
      .push_data (meas_push_data),
      .pop_valid (meas_valid),
      .pop_ready (meas_ready),
      .pop_data  (meas),
      .count     (meas_queue_count)
  );

  // registers
  drn_corr_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .status         (engine_status),
      .mbox_empty     (engine_mbox_empty),
      .evt_late       (engine_late),
      .evt_discard    (engine_discard),
      .evt_bad_channel(bad_channel),
      .evt_dump_drop  (engine_dump_drop),
      .meas_drop      (meas_drop)
  );

`ifndef SYNTHESIS
  logic [NUM_CHANNELS-1:0] check_mbox_empty;
  logic [NUM_CHANNELS-1:0] check_mbox_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_mbox_empty   <= '0;
      check_mbox_written <= '0;
    end else begin
      check_mbox_empty   <= mbox_empty;
      check_mbox_written <= (mbox_accept && mbox_in_range) ? NUM_CHANNELS'(1) << mbox.channel : '0;
    end
  end

  a_mbox_write_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(engine_mbox_write))
  else $error("drn_corr: mailbox write to more than one engine");
  a_mbox_not_in_reset :
  assert property (@(posedge clk) !rst_n |-> mbox_empty == '0)
  else $error("drn_corr: mailbox empty flag high during reset");
  a_mbox_flag_falls_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check_mbox_empty & ~mbox_empty) == check_mbox_written)
  else $error("drn_corr: mailbox empty flag fell without a write");
  a_dump_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid && !dump_ready |=> dump_valid && $stable(
      dump
  ))
  else $error("drn_corr: dump changed while stalled");
  a_meas_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) inflight |-> meas_push_ready)
  else $error("drn_corr: measurement queue overflow");
  logic [COUNT_W-1:0] check_tick_count;
  logic check_ticked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_ticked <= 1'b0;
    end else if (tick.valid) begin
      check_ticked <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tick.valid) begin
      check_tick_count <= tick.count;
    end
  end

  a_epoch_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch.valid && (tick.valid || check_ticked) |->
      epoch.count > (tick.valid ? tick.count : check_tick_count))
  else $error("drn_corr: measurement epoch announced too late");

  a_epoch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch.valid && epoch_first_valid |->
      epoch.count > (epoch_second_valid ? epoch_second_count : epoch_first_count))
  else $error("drn_corr: measurement epochs announced out of order");

  a_epoch_latched_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_meas_done == '0 || engine_meas_done == '1)
  else $error("drn_corr: engines latched an epoch in different cycles");
  a_latch_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) latch_outstanding <= 2'd2)
  else $error("drn_corr: measurement latches overlap");
`endif

endmodule
