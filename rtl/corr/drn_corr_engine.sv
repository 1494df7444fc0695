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
  localparam int unsigned NUM_ACC = 8;
  localparam logic [$clog2(SLOTS+1)-1:0] COUNT_SLOTS = ($clog2(SLOTS + 1))'(SLOTS);
  localparam logic [CHANNEL_W-1:0] BASE_CHANNEL = CHANNEL_W'(ENGINE * SLOTS);

  typedef logic signed [WIPE_W-1:0] wipe_t;
  typedef logic signed [ACC_W:0] sum_t;

  // one slot visit as it moves down the pipeline
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    drn_sample_t [NUM_INPUTS-1:0] samples;
    drn_sample_t sample;
    logic [COUNT_W-1:0] count;
    logic noise;
    logic epoch_hit;
    logic cmd_valid;
    drn_mbox_t cmd;
    logic ctx_valid;
    drn_corr_nco_t nco;
    drn_corr_acc_t acc;
    logic start_lt_high;
    logic start_eq_high;
    logic start_le_low;
    logic armed_eq_high;
    logic armed_eq_low;
    logic update_ok;
    drn_corr_tap_t prompt;
    drn_corr_tap_t late;
    logic prompt_valid;
    logic late_valid;
    logic signed [LO_W-1:0] cosine;
    logic signed [LO_W-1:0] sine;
    logic late_start;
    logic arm;
    logic kill;
    logic go;
    logic [31:0] carrier_sum;
    logic carrier_carry;
    logic [31:0] code_sum;
    logic code_carry;
    logic [31:0] cycles_sum;
    logic early;
    logic [CHIP_W-1:0] index;
    logic wrap;
    logic mark_epoch;
    logic mark_half;
    wipe_t wipe_i;
    wipe_t wipe_q;
    logic [31:0] epoch_sum;
    drn_corr_tap_t [HISTORY-1:0] history;
    logic [FILL_W-1:0] fill;
    wipe_t [NUM_ACC-1:0] contribution;
    sum_t [NUM_ACC-1:0] total;
    logic signed [ACC_W-1:0] ip_half;
    logic signed [ACC_W-1:0] qp_half;
    logic [CHIP_W-1:0] blanked;
  } work_t;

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
  work_t [LAST_STAGE-1:0] stage_d;
  work_t [  LAST_STAGE:1] stage_q;
  logic  [  LAST_STAGE:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST_STAGE-1:1], sweep_active};
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned stage = 1; stage <= LAST_STAGE; stage++) begin
      stage_q[stage] <= stage_d[stage-1];
    end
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
    stage_d[0] = '0;
    stage_d[0].slot = sweep_slot;
    stage_d[0].samples = sample_q;
    stage_d[0].count = count_q;
    stage_d[0].noise = noise_q;
    stage_d[0].epoch_hit = epoch_hit_q;
    stage_d[0].cmd_valid = mbox_read;
    stage_d[0].cmd = mbox_read_data;
    stage_d[0].ctx_valid = ctx_valid[sweep_slot];
  end

  // stage 1, compares and taps
  logic cmd1_update;
  logic swap1;

  always_comb begin
    stage_d[1] = stage_q[1];
    if (!stage_q[1].ctx_valid) begin
      stage_d[1].nco = '0;
      stage_d[1].acc = '0;
    end else begin
      stage_d[1].nco = nco_rdata;
      stage_d[1].acc = acc_rdata;
    end

    // an input beyond the build's count reads input 0
    stage_d[1].sample = stage_q[1].samples[0];
    for (int unsigned source = 1; source < NUM_INPUTS; source++) begin
      if (stage_d[1].nco.input_sel == INPUT_W'(source)) begin
        stage_d[1].sample = stage_q[1].samples[source];
      end
    end

    // 64-bit compares are split in halves to meet the clock
    stage_d[1].start_lt_high = stage_q[1].cmd.start_count[63:32] < stage_q[1].count[63:32];
    stage_d[1].start_eq_high = stage_q[1].cmd.start_count[63:32] == stage_q[1].count[63:32];
    stage_d[1].start_le_low  = stage_q[1].cmd.start_count[31:0] <= stage_q[1].count[31:0];
    stage_d[1].armed_eq_high = stage_d[1].nco.start_count[63:32] == stage_q[1].count[63:32];
    stage_d[1].armed_eq_low  = stage_d[1].nco.start_count[31:0] == stage_q[1].count[31:0];

    // prompt and late taps
    case (stage_d[1].nco.spacing)
      2'd3: begin
        stage_d[1].prompt = stage_d[1].nco.history[2];
        stage_d[1].late = stage_d[1].nco.history[5];
        stage_d[1].prompt_valid = stage_d[1].nco.fill >= FILL_W'(3);
        stage_d[1].late_valid = stage_d[1].nco.fill >= FILL_W'(6);
      end
      2'd2: begin
        stage_d[1].prompt = stage_d[1].nco.history[1];
        stage_d[1].late = stage_d[1].nco.history[3];
        stage_d[1].prompt_valid = stage_d[1].nco.fill >= FILL_W'(2);
        stage_d[1].late_valid = stage_d[1].nco.fill >= FILL_W'(4);
      end
      default: begin
        stage_d[1].prompt = stage_d[1].nco.history[0];
        stage_d[1].late = stage_d[1].nco.history[1];
        stage_d[1].prompt_valid = stage_d[1].nco.fill >= FILL_W'(1);
        stage_d[1].late_valid = stage_d[1].nco.fill >= FILL_W'(2);
      end
    endcase

    stage_d[1].cosine = lo_cos(stage_d[1].nco.carrier_phase[31-:LO_INDEX_W]);
    stage_d[1].sine = lo_sin(stage_d[1].nco.carrier_phase[31-:LO_INDEX_W]);

    // update words wait for the next prompt epoch
    stage_d[1].update_ok = stage_q[1].cmd.gen == stage_d[1].nco.gen &&
        stage_d[1].nco.state != SLOT_IDLE;
    cmd1_update = stage_q[1].cmd_valid && stage_q[1].cmd.op == MBOX_UPDATE && stage_d[1].update_ok;
    if (cmd1_update) begin
      stage_d[1].nco.pending = 1'b1;
      stage_d[1].nco.pending_carrier = stage_q[1].cmd.carrier_word;
      stage_d[1].nco.pending_code = stage_q[1].cmd.code_word;
      stage_d[1].nco.cn0 = stage_q[1].cmd.cn0;
      stage_d[1].nco.lock = stage_q[1].cmd.lock;
    end
    swap1 = stage_d[1].prompt.epoch && stage_d[1].nco.pending;
    if (swap1) begin
      stage_d[1].nco.pending = 1'b0;
      stage_d[1].nco.carrier_word = stage_d[1].nco.pending_carrier;
      stage_d[1].nco.code_word = stage_d[1].nco.pending_code;
    end
  end

  // stage 2, command outcome and oscillators
  logic cmd2_start;
  logic cmd2_stop;
  logic armed2_due;

  always_comb begin
    stage_d[2] = stage_q[2];
    cmd2_start = stage_q[2].cmd_valid && stage_q[2].cmd.op == MBOX_START;
    cmd2_stop = stage_q[2].cmd_valid && stage_q[2].cmd.op == MBOX_STOP;
    armed2_due = stage_q[2].nco.state == SLOT_ARMED && stage_q[2].armed_eq_high &&
        stage_q[2].armed_eq_low;

    stage_d[2].late_start = stage_q[2].start_lt_high ||
        (stage_q[2].start_eq_high && stage_q[2].start_le_low);
    stage_d[2].arm = cmd2_start && !stage_d[2].late_start;
    stage_d[2].kill = (cmd2_start && stage_d[2].late_start) || cmd2_stop;
    stage_d[2].go = !cmd2_start && !cmd2_stop && (stage_q[2].nco.state == SLOT_RUN || armed2_due);

    {stage_d[2].carrier_carry, stage_d[2].carrier_sum} =
        {1'b0, stage_q[2].nco.carrier_phase} + {1'b0, stage_q[2].nco.carrier_word};
    {stage_d[2].code_carry, stage_d[2].code_sum} =
        {1'b0, stage_q[2].nco.code_phase} + {1'b0, stage_q[2].nco.code_word};

    // start and stop
    if (stage_d[2].arm) begin
      stage_d[2].nco = '0;
      stage_d[2].nco.state = SLOT_ARMED;
      stage_d[2].nco.gen = stage_q[2].cmd.gen;
      stage_d[2].nco.input_sel = stage_q[2].cmd.input_sel;
      stage_d[2].nco.spacing = (stage_q[2].cmd.spacing == 2'd0) ? 2'd1 : stage_q[2].cmd.spacing;
      stage_d[2].nco.start_count = stage_q[2].cmd.start_count;
      stage_d[2].nco.carrier_word = stage_q[2].cmd.carrier_word;
      stage_d[2].nco.code_phase = stage_q[2].cmd.code_fraction;
      stage_d[2].nco.code_word = stage_q[2].cmd.code_word;
      stage_d[2].nco.cn0 = stage_q[2].cmd.cn0;
      stage_d[2].nco.lock = stage_q[2].cmd.lock;
      stage_d[2].acc = '0;
    end else if (stage_d[2].kill) begin
      stage_d[2].nco.state = SLOT_IDLE;
      stage_d[2].nco.gen   = stage_q[2].cmd.gen;
    end
  end

  // acknowledge every mailbox read
  assign ack_push = valid_q[2] && stage_q[2].cmd_valid;
  assign ack_push_data = '{
          slot: stage_q[2].slot,
          ack: '{
              channel: BASE_CHANNEL + CHANNEL_W'(stage_q[2].slot),
              gen: stage_q[2].cmd.gen,
              op: stage_q[2].cmd.op,
              late: stage_q[2].cmd.op == MBOX_START && stage_d[2].late_start
          }
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_late    <= 1'b0;
      evt_discard <= 1'b0;
    end else begin
      evt_late <= ack_push && ack_push_data.ack.late;
      evt_discard <= ack_push && (stage_q[2].cmd.op == MBOX_NONE ||
          (stage_q[2].cmd.op == MBOX_UPDATE && !stage_q[2].update_ok));
    end
  end


  // wipe-off products, ready in stage 4
  logic [PRODUCT_W-1:0] i_cos;
  logic [PRODUCT_W-1:0] q_sin;
  logic [PRODUCT_W-1:0] q_cos;
  logic [PRODUCT_W-1:0] i_sin;

  drn_mult #(
      .A_W   (LO_W),
      .B_W   (LO_W),
      .SIGNED(1'b1)
  ) u_mult_i_cos (
      .clk(clk),
      .a  (stage_q[2].sample.i),
      .b  (stage_q[2].cosine),
      .p  (i_cos)
  );

  drn_mult #(
      .A_W   (LO_W),
      .B_W   (LO_W),
      .SIGNED(1'b1)
  ) u_mult_q_sin (
      .clk(clk),
      .a  (stage_q[2].sample.q),
      .b  (stage_q[2].sine),
      .p  (q_sin)
  );

  drn_mult #(
      .A_W   (LO_W),
      .B_W   (LO_W),
      .SIGNED(1'b1)
  ) u_mult_q_cos (
      .clk(clk),
      .a  (stage_q[2].sample.q),
      .b  (stage_q[2].cosine),
      .p  (q_cos)
  );

  drn_mult #(
      .A_W   (LO_W),
      .B_W   (LO_W),
      .SIGNED(1'b1)
  ) u_mult_i_sin (
      .clk(clk),
      .a  (stage_q[2].sample.i),
      .b  (stage_q[2].sine),
      .p  (i_sin)
  );

  // stage 3, cycle count and code
  logic cgen_chip;
  logic [CHIP_W-1:0] cgen_index;
  logic cgen_last;
  logic cgen_advance;
  logic [SLOT_W-1:0] cgen_slot;

  // keep the generator's slot index in range while the stage is empty
  assign cgen_slot = valid_q[3] ? stage_q[3].slot : '0;
  assign cgen_advance = valid_q[3] && stage_q[3].go && stage_q[3].code_carry;

  drn_cgen #(
      .SLOTS(SLOTS)
  ) u_cgen (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (cgen_slot),
      .load   (valid_q[3] && stage_q[3].arm),
      .code   (stage_q[3].cmd.code),
      .advance(cgen_advance),
      .chip   (cgen_chip),
      .index  (cgen_index),
      .last   (cgen_last)
  );

  always_comb begin
    stage_d[3] = stage_q[3];
    stage_d[3].cycles_sum = stage_q[3].nco.carrier_cycles + {32{stage_q[3].nco.carrier_word[31]}} +
        32'(stage_q[3].carrier_carry);
    stage_d[3].early = cgen_chip;
    stage_d[3].index = cgen_index;
    stage_d[3].wrap = stage_q[3].go && stage_q[3].code_carry && cgen_last;
    stage_d[3].mark_epoch = stage_q[3].nco.advanced && cgen_index == '0;
    stage_d[3].mark_half = stage_q[3].nco.advanced && cgen_index == HALF_CHIP;
  end

  // stage 4, wipe-off and history
  wipe_t wipe4_i;
  wipe_t wipe4_q;

  assign wipe4_i = WIPE_W'($signed(i_cos)) + WIPE_W'($signed(q_sin));
  assign wipe4_q = WIPE_W'($signed(q_cos)) - WIPE_W'($signed(i_sin));

  always_comb begin
    stage_d[4] = stage_q[4];
    if (stage_q[4].sample.blank) begin
      stage_d[4].wipe_i = '0;
      stage_d[4].wipe_q = '0;
    end else begin
      stage_d[4].wipe_i = wipe4_i;
      stage_d[4].wipe_q = wipe4_q;
    end
    stage_d[4].epoch_sum = stage_q[4].nco.epoch + 32'(stage_q[4].wrap);
    stage_d[4].history = {
      stage_q[4].nco.history[HISTORY-2:0],
      drn_corr_tap_t
'{chip: stage_q[4].early, epoch: stage_q[4].mark_epoch, half: stage_q[4].mark_half}
    };
    if (stage_q[4].nco.fill == FILL_W'(HISTORY)) begin
      stage_d[4].fill = FILL_W'(HISTORY);
    end else begin
      stage_d[4].fill = stage_q[4].nco.fill + 1'b1;
    end
  end

  // stage 5, tap signs
  function automatic wipe_t tap_value(logic enable, logic chip, wipe_t value);
    if (!enable) begin
      return '0;
    end else if (chip) begin
      return -value;
    end else begin
      return value;
    end
  endfunction

  always_comb begin
    stage_d[5] = stage_q[5];
    stage_d[5].contribution[0] = tap_value(1'b1, stage_q[5].early, stage_q[5].wipe_i);
    stage_d[5].contribution[1] = tap_value(1'b1, stage_q[5].early, stage_q[5].wipe_q);
    stage_d[5].contribution[2] =
        tap_value(stage_q[5].prompt_valid, stage_q[5].prompt.chip, stage_q[5].wipe_i);
    stage_d[5].contribution[3] =
        tap_value(stage_q[5].prompt_valid, stage_q[5].prompt.chip, stage_q[5].wipe_q);
    stage_d[5].contribution[4] =
        tap_value(stage_q[5].late_valid, stage_q[5].late.chip, stage_q[5].wipe_i);
    stage_d[5].contribution[5] =
        tap_value(stage_q[5].late_valid, stage_q[5].late.chip, stage_q[5].wipe_q);
    stage_d[5].contribution[6] = tap_value(1'b1, stage_q[5].noise, stage_q[5].wipe_i);
    stage_d[5].contribution[7] = tap_value(1'b1, stage_q[5].noise, stage_q[5].wipe_q);
  end

  // stage 6, accumulate
  logic signed [NUM_ACC-1:0][ACC_W-1:0] acc6;

  assign acc6 = {
    stage_q[6].acc.qnoise,
    stage_q[6].acc.inoise,
    stage_q[6].acc.ql,
    stage_q[6].acc.il,
    stage_q[6].acc.qp,
    stage_q[6].acc.ip,
    stage_q[6].acc.qe,
    stage_q[6].acc.ie
  };

  logic dump6;

  always_comb begin
    stage_d[6] = stage_q[6];
    dump6 = stage_q[6].prompt.epoch;
    for (int unsigned which = 0; which < NUM_ACC; which++) begin
      stage_d[6].total[which] = (dump6 ? '0 : sum_t'($signed(acc6[which]))) +
          sum_t'(stage_q[6].contribution[which]);
    end
    if (dump6) begin
      stage_d[6].ip_half = '0;
      stage_d[6].qp_half = '0;
    end else if (stage_q[6].prompt.half) begin
      stage_d[6].ip_half = stage_q[6].acc.ip;
      stage_d[6].qp_half = stage_q[6].acc.qp;
    end else begin
      stage_d[6].ip_half = stage_q[6].acc.ip_half;
      stage_d[6].qp_half = stage_q[6].acc.qp_half;
    end
    if (dump6) begin
      stage_d[6].blanked = CHIP_W'(stage_q[6].sample.blank);
    end else if (stage_q[6].sample.blank && stage_q[6].acc.blanked != BLANK_MAX) begin
      stage_d[6].blanked = stage_q[6].acc.blanked + 1'b1;
    end else begin
      stage_d[6].blanked = stage_q[6].acc.blanked;
    end
  end

  // stage 7, saturate and dump
  function automatic logic signed [ACC_W-1:0] saturate(sum_t value);
    if (value > sum_t'(ACC_MAX)) begin
      return ACC_MAX;
    end else if (value < sum_t'(ACC_MIN)) begin
      return ACC_MIN;
    end else begin
      return ACC_W'(value);
    end
  endfunction

  drn_corr_acc_t acc7;
  logic dump_push;
  logic dump_push_ready;
  drn_dump_t dump_push_data;
  logic [$clog2(SLOTS+1)-1:0] dump_fifo_count;

  always_comb begin
    acc7.ie = saturate(stage_q[7].total[0]);
    acc7.qe = saturate(stage_q[7].total[1]);
    acc7.ip = saturate(stage_q[7].total[2]);
    acc7.qp = saturate(stage_q[7].total[3]);
    acc7.il = saturate(stage_q[7].total[4]);
    acc7.ql = saturate(stage_q[7].total[5]);
    acc7.inoise = saturate(stage_q[7].total[6]);
    acc7.qnoise = saturate(stage_q[7].total[7]);
    acc7.ip_half = stage_q[7].ip_half;
    acc7.qp_half = stage_q[7].qp_half;
    acc7.blanked = stage_q[7].blanked;

    stage_d[7] = stage_q[7];
    if (stage_q[7].go) begin
      stage_d[7].acc = acc7;
    end
  end

  assign dump_push = valid_q[7] && stage_q[7].go && stage_q[7].prompt.epoch;
  assign dump_push_data = '{
          channel: BASE_CHANNEL + CHANNEL_W'(stage_q[7].slot),
          gen: stage_q[7].nco.gen,
          ie: stage_q[7].acc.ie,
          qe: stage_q[7].acc.qe,
          ip: stage_q[7].acc.ip,
          qp: stage_q[7].acc.qp,
          il: stage_q[7].acc.il,
          ql: stage_q[7].acc.ql,
          inoise: stage_q[7].acc.inoise,
          qnoise: stage_q[7].acc.qnoise,
          ip_half: stage_q[7].acc.ip_half,
          qp_half: stage_q[7].acc.qp_half,
          epoch: stage_q[7].nco.epoch,
          epoch_count: stage_q[7].count,
          blanked: stage_q[7].acc.blanked
      };

  drn_fifo #(
      .T    (drn_dump_t),
      .DEPTH(SLOTS)
  ) u_dump_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(dump_push),
      .push_ready(dump_push_ready),
      .push_data (dump_push_data),
      .pop_valid (dump_valid),
      .pop_ready (dump_pop),
      .pop_data  (dump),
      .count     (dump_fifo_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_dump_drop <= 1'b0;
    end else begin
      evt_dump_drop <= dump_push && !dump_push_ready;
    end
  end

  // stage 8, next context and measurement
  drn_corr_meas_t meas8;
  logic meas_write;

  always_comb begin
    stage_d[8] = stage_q[8];
    if (stage_q[8].go) begin
      stage_d[8].nco.state = SLOT_RUN;
      stage_d[8].nco.carrier_phase = stage_q[8].carrier_sum;
      stage_d[8].nco.carrier_cycles = stage_q[8].cycles_sum;
      stage_d[8].nco.code_phase = stage_q[8].code_sum;
      stage_d[8].nco.epoch = stage_q[8].epoch_sum;
      stage_d[8].nco.history = stage_q[8].history;
      stage_d[8].nco.advanced = stage_q[8].code_carry;
      stage_d[8].nco.fill = stage_q[8].fill;
    end

    meas8 = '0;
    meas8.gen = stage_d[8].nco.gen;
    if (stage_q[8].go) begin
      meas8.active = 1'b1;
      meas8.epoch = stage_q[8].nco.epoch;
      meas8.chip = stage_q[8].index;
      meas8.code_fraction = stage_q[8].nco.code_phase;
      meas8.carrier_cycles = stage_q[8].nco.carrier_cycles;
      meas8.carrier_fraction = stage_q[8].nco.carrier_phase;
      meas8.carrier_word = stage_q[8].nco.carrier_word;
      meas8.cn0 = stage_q[8].nco.cn0;
      meas8.lock = stage_q[8].nco.lock;
    end
  end

  assign meas_write = valid_q[8] && stage_q[8].epoch_hit;

  drn_ram_1r1w #(
      .T    (drn_corr_meas_t),
      .DEPTH(SLOTS)
  ) u_meas_buffer (
      .clk  (clk),
      .we   (meas_write),
      .waddr(stage_q[8].slot),
      .wdata(meas8),
      .re   (meas_read),
      .raddr(meas_slot),
      .rdata(meas_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_done <= 1'b0;
    end else begin
      meas_done <= meas_write && stage_q[8].slot == SLOT_W'(SLOTS - 1);
    end
  end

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
  logic [SLOTS-1:0][COUNT_W-1:0] check_meas_count;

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
    if (meas_write) begin
      check_meas_count[stage_q[8].slot] <= stage_q[8].count;
    end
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

  a_dump_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_push |-> dump_push_ready && dump_fifo_count < COUNT_SLOTS)
  else $error("drn_corr_engine: dump FIFO overflow");

  a_meas_same_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_done |-> check_meas_count == {SLOTS{check_meas_count[0]}})
  else $error("drn_corr_engine: slots latched different sample counts for one epoch");

  a_cgen_no_load_and_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(valid_q[3] && stage_q[3].arm && cgen_advance))
  else $error("drn_corr_engine: code generator loaded and advanced together");
`endif

endmodule
