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

  localparam int unsigned HAND_STAGE = 4;
  localparam int unsigned LAST_STAGE = SLOTS - 1;
  localparam logic [CHANNEL_W-1:0] BASE_CHANNEL = CHANNEL_W'(ENGINE * SLOTS);

  // slot sweep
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

  // sweep banks, one written per tick
  logic bank_current;
  drn_sample_t [1:0][NUM_INPUTS-1:0] bank_samples;
  logic [1:0][COUNT_W-1:0] bank_count;
  logic [1:0] bank_noise;
  logic [1:0] bank_epoch_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_current <= 1'b0;
    end else if (tick.valid) begin
      bank_current <= !bank_current;
    end
  end

  always_ff @(posedge clk) begin
    if (tick.valid) begin
      bank_samples[!bank_current]   <= samples;
      bank_count[!bank_current]     <= tick.count;
      bank_noise[!bank_current]     <= noise;
      bank_epoch_hit[!bank_current] <= epoch_hit;
    end
  end

  // mailboxes
  drn_mbox_t mbox_read_data;
  drn_corr_cmd_t cmd;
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

  assign cmd = '{
          op: mbox_read_data.op,
          gen: mbox_read_data.gen,
          input_sel: mbox_read_data.input_sel,
          code: mbox_read_data.code,
          carrier_word: mbox_read_data.carrier_word,
          code_word: mbox_read_data.code_word,
          start_count: mbox_read_data.start_count,
          code_fraction: mbox_read_data.code_fraction,
          spacing: mbox_read_data.spacing,
          cn0: mbox_read_data.cn0,
          lock: mbox_read_data.lock
      };

  // stages 0 to 4, commands, oscillators and code
  logic [LO_W-1:0] mult_i;
  logic [LO_W-1:0] mult_q;
  logic [LO_W-1:0] mult_cosine;
  logic [LO_W-1:0] mult_sine;
  logic hand_valid;
  logic [SLOT_W-1:0] hand_slot;
  logic hand_bank;
  logic hand_go;
  drn_corr_accum_in_t hand_accum;
  drn_corr_meas_in_t hand_meas;
  drn_corr_status_t hand_status;

  drn_corr_nco #(
      .NUM_INPUTS  (NUM_INPUTS),
      .BASE_CHANNEL(BASE_CHANNEL)
  ) u_nco (
      .clk          (clk),
      .rst_n        (rst_n),
      .visit        (sweep_active),
      .visit_slot   (sweep_slot),
      .visit_bank   (bank_current),
      .cmd_valid    (mbox_read),
      .cmd          (cmd),
      .samples      (bank_samples),
      .count        (bank_count),
      .mult_i       (mult_i),
      .mult_q       (mult_q),
      .mult_cosine  (mult_cosine),
      .mult_sine    (mult_sine),
      .ack_push     (ack_push),
      .ack_push_data(ack_push_data),
      .evt_late     (evt_late),
      .evt_discard  (evt_discard),
      .hand_valid   (hand_valid),
      .hand_slot    (hand_slot),
      .hand_bank    (hand_bank),
      .hand_go      (hand_go),
      .hand_accum   (hand_accum),
      .hand_meas    (hand_meas),
      .hand_status  (hand_status)
  );

  // stages 2 to 7, wipe-off, accumulators and dumps
  drn_corr_accum #(
      .BASE_CHANNEL(BASE_CHANNEL)
  ) u_accum (
      .clk          (clk),
      .rst_n        (rst_n),
      .mult_i       (mult_i),
      .mult_q       (mult_q),
      .mult_cosine  (mult_cosine),
      .mult_sine    (mult_sine),
      .hand_valid   (hand_valid),
      .hand_slot    (hand_slot),
      .hand_bank    (hand_bank),
      .hand_go      (hand_go),
      .hand         (hand_accum),
      .noise        (bank_noise),
      .count        (bank_count),
      .dump_valid   (dump_valid),
      .dump_pop     (dump_pop),
      .dump         (dump),
      .evt_dump_drop(evt_dump_drop)
  );

  // stages 5 to 8, measurement latch
  drn_corr_meas u_meas (
      .clk          (clk),
      .rst_n        (rst_n),
      .hand_valid   (hand_valid),
      .hand_slot    (hand_slot),
      .hand_bank    (hand_bank),
      .hand_go      (hand_go),
      .hand         (hand_meas),
      .epoch_hit    (bank_epoch_hit),
      .carrier_sense(carrier_sense),
      .read         (meas_read),
      .read_slot    (meas_slot),
      .read_data    (meas_data),
      .done         (meas_done)
  );

  // stages 5 to 9, status copies
  logic [LAST_STAGE:HAND_STAGE+1] status_valid_q;
  logic [LAST_STAGE:HAND_STAGE+1][SLOT_W-1:0] status_slot_q;
  drn_corr_status_t [LAST_STAGE:HAND_STAGE+1] status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid_q <= '0;
    end else begin
      status_valid_q <= {status_valid_q[LAST_STAGE-1:HAND_STAGE+1], hand_valid};
    end
  end

  always_ff @(posedge clk) begin
    status_slot_q <= {status_slot_q[LAST_STAGE-1:HAND_STAGE+1], hand_slot};
    status_q <= {status_q[LAST_STAGE-1:HAND_STAGE+1], hand_status};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
    end else if (status_valid_q[LAST_STAGE]) begin
      status[status_slot_q[LAST_STAGE]] <= status_q[LAST_STAGE];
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

  a_visit_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active == (check_since < 4'(SLOTS)) && (!sweep_active || sweep_slot == SLOT_W'(check_since)))
  else $error("drn_corr_engine: visit outside the slot's stage 0");

  a_hand_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand_valid == check_valid[HAND_STAGE] &&
      (!hand_valid || hand_slot == check_slot[HAND_STAGE]))
  else $error("drn_corr_engine: hand-off outside the slot's stage 4");

  a_status_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid_q[LAST_STAGE] == check_valid[LAST_STAGE] &&
      (!status_valid_q[LAST_STAGE] || status_slot_q[LAST_STAGE] == check_slot[LAST_STAGE]))
  else $error("drn_corr_engine: status written outside the slot's stage 9");

  a_mbox_own_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbox_read |-> mbox_read_data.channel == BASE_CHANNEL + CHANNEL_W'(sweep_slot))
  else $error("drn_corr_engine: mailbox entry of another channel read");
`endif

endmodule
