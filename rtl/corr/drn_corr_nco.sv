module drn_corr_nco
  import drn_pkg::*;
  import drn_corr_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 3,
    parameter logic [CHANNEL_W-1:0] BASE_CHANNEL = '0,
    localparam int unsigned SLOTS = SLOTS_PER_ENGINE
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            visit,
    input  logic               [SLOT_W-1:0]                 visit_slot,
    input  logic                                            visit_bank,
    input  logic                                            cmd_valid,
    input  drn_corr_cmd_t                                   cmd,
    input  drn_sample_t        [       1:0][NUM_INPUTS-1:0] samples,
    input  logic               [       1:0][   COUNT_W-1:0] count,
    output logic               [  LO_W-1:0]                 mult_i,
    output logic               [  LO_W-1:0]                 mult_q,
    output logic               [  LO_W-1:0]                 mult_cosine,
    output logic               [  LO_W-1:0]                 mult_sine,
    output logic                                            ack_push,
    output drn_corr_ack_t                                   ack_push_data,
    output logic                                            evt_late,
    output logic                                            evt_discard,
    output logic                                            hand_valid,
    output logic               [SLOT_W-1:0]                 hand_slot,
    output logic                                            hand_bank,
    output logic                                            hand_go,
    output drn_corr_accum_in_t                              hand_accum,
    output drn_corr_meas_in_t                               hand_meas,
    output drn_corr_status_t                                hand_status
);

  // stage registers
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic bank;
    logic ctx_valid;
    logic cmd_valid;
    drn_corr_cmd_t cmd;
  } stage1_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic bank;
    logic ctx_valid;
    logic cmd_valid;
    drn_corr_cmd_t cmd;
    logic start_lt_high;
    logic start_eq_high;
    logic start_le_low;
    logic armed_eq_high;
    logic armed_eq_low;
    logic update_ok;
    drn_corr_tap_t prompt;
    logic prompt_valid;
    logic late_chip;
    logic late_valid;
    logic signed [LO_W-1:0] cosine;
    logic signed [LO_W-1:0] sine;
    drn_sample_t sample;
    drn_corr_nco_t nco;
  } stage2_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic bank;
    logic ctx_valid;
    logic arm;
    logic go;
    drn_code_t code;
    drn_corr_tap_t prompt;
    logic prompt_valid;
    logic late_chip;
    logic late_valid;
    logic blank;
    logic [31:0] carrier_sum;
    logic carrier_carry;
    logic [31:0] code_sum;
    logic code_carry;
    drn_corr_nco_t nco;
  } stage3_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic bank;
    logic ctx_valid;
    logic arm;
    logic go;
    drn_corr_tap_t prompt;
    logic prompt_valid;
    logic late_chip;
    logic late_valid;
    logic blank;
    logic [31:0] carrier_sum;
    logic [31:0] code_sum;
    logic code_carry;
    logic [31:0] cycles_sum;
    logic early;
    logic [CHIP_W-1:0] index;
    logic wrap;
    logic mark_epoch;
    logic mark_half;
    drn_corr_nco_t nco;
  } stage4_t;

  logic [4:1] valid_q;
  stage1_t stage1_q;
  stage2_t stage2_d;
  stage2_t stage2_q;
  stage3_t stage3_d;
  stage3_t stage3_q;
  stage4_t stage4_d;
  stage4_t stage4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:1], visit};
    end
  end

  always_ff @(posedge clk) begin
    stage2_q <= stage2_d;
    stage3_q <= stage3_d;
    stage4_q <= stage4_d;
  end

  // context register file and its valid bits
  logic [SLOTS-1:0] ctx_valid;
  logic ctx_write;
  logic [SLOT_W-1:0] ctx_write_slot;
  drn_corr_nco_t ctx_wdata;
  drn_corr_nco_t ctx_rdata;

  assign ctx_write = valid_q[4];
  assign ctx_write_slot = stage4_q.slot;

  drn_ram_1r1w #(
      .T    (drn_corr_nco_t),
      .DEPTH(SLOTS),
      .MACRO(1'b1)
  ) u_ctx (
      .clk  (clk),
      .we   (ctx_write),
      .waddr(ctx_write_slot),
      .wdata(ctx_wdata),
      .re   (visit),
      .raddr(visit_slot),
      .rdata(ctx_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid <= '0;
    end else if (ctx_write) begin
      ctx_valid[ctx_write_slot] <= 1'b1;
    end
  end

  // stage 0, visit and mailbox entry
  always_ff @(posedge clk) begin
    stage1_q <= '{
        slot: visit_slot,
        bank: visit_bank,
        ctx_valid: ctx_valid[visit_slot],
        cmd_valid: cmd_valid,
        cmd: cmd
    };
  end

  // stage 1, compares and taps
  drn_corr_nco_t nco1;
  logic [COUNT_W-1:0] count1;
  logic cmd1_update;
  logic swap1;

  assign count1 = count[stage1_q.bank];

  always_comb begin
    // a slot not written since reset is the all-zero context
    nco1 = stage1_q.ctx_valid ? ctx_rdata : '0;

    stage2_d = '0;
    stage2_d.slot = stage1_q.slot;
    stage2_d.bank = stage1_q.bank;
    stage2_d.ctx_valid = stage1_q.ctx_valid;
    stage2_d.cmd_valid = stage1_q.cmd_valid;
    stage2_d.cmd = stage1_q.cmd;

    // an input beyond the build's count reads input 0
    stage2_d.sample = samples[stage1_q.bank][0];
    for (int unsigned source = 1; source < NUM_INPUTS; source++) begin
      if (nco1.input_sel == INPUT_W'(source)) begin
        stage2_d.sample = samples[stage1_q.bank][source];
      end
    end

    // 64-bit compares are split in halves to meet the clock
    stage2_d.start_lt_high = stage1_q.cmd.start_count[63:32] < count1[63:32];
    stage2_d.start_eq_high = stage1_q.cmd.start_count[63:32] == count1[63:32];
    stage2_d.start_le_low  = stage1_q.cmd.start_count[31:0] <= count1[31:0];
    stage2_d.armed_eq_high = nco1.start_count[63:32] == count1[63:32];
    stage2_d.armed_eq_low  = nco1.start_count[31:0] == count1[31:0];

    // prompt and late taps
    case (nco1.spacing)
      2'd3: begin
        stage2_d.prompt = nco1.history[2];
        stage2_d.late_chip = nco1.history[5].chip;
        stage2_d.prompt_valid = nco1.fill >= FILL_W'(3);
        stage2_d.late_valid = nco1.fill >= FILL_W'(6);
      end
      2'd2: begin
        stage2_d.prompt = nco1.history[1];
        stage2_d.late_chip = nco1.history[3].chip;
        stage2_d.prompt_valid = nco1.fill >= FILL_W'(2);
        stage2_d.late_valid = nco1.fill >= FILL_W'(4);
      end
      default: begin
        stage2_d.prompt = nco1.history[0];
        stage2_d.late_chip = nco1.history[1].chip;
        stage2_d.prompt_valid = nco1.fill >= FILL_W'(1);
        stage2_d.late_valid = nco1.fill >= FILL_W'(2);
      end
    endcase

    stage2_d.cosine = lo_cos(nco1.carrier_phase[31-:LO_INDEX_W]);
    stage2_d.sine = lo_sin(nco1.carrier_phase[31-:LO_INDEX_W]);

    // update words wait for the next prompt epoch
    stage2_d.update_ok = stage1_q.cmd.gen == nco1.gen && nco1.state != SLOT_IDLE;
    cmd1_update = stage1_q.cmd_valid && stage1_q.cmd.op == MBOX_UPDATE && stage2_d.update_ok;
    stage2_d.nco = nco1;
    if (cmd1_update) begin
      stage2_d.nco.pending = 1'b1;
      stage2_d.nco.pending_carrier = stage1_q.cmd.carrier_word;
      stage2_d.nco.pending_code = stage1_q.cmd.code_word;
      stage2_d.nco.cn0 = stage1_q.cmd.cn0;
      stage2_d.nco.lock = stage1_q.cmd.lock;
    end
    swap1 = stage2_d.prompt.epoch && stage2_d.nco.pending;
    if (swap1) begin
      stage2_d.nco.pending = 1'b0;
      stage2_d.nco.carrier_word = stage2_d.nco.pending_carrier;
      stage2_d.nco.code_word = stage2_d.nco.pending_code;
    end
  end

  // stage 2, command outcome and oscillators
  logic cmd2_start;
  logic cmd2_stop;
  logic armed2_due;
  logic late2_start;

  assign cmd2_start = stage2_q.cmd_valid && stage2_q.cmd.op == MBOX_START;
  assign cmd2_stop = stage2_q.cmd_valid && stage2_q.cmd.op == MBOX_STOP;
  assign armed2_due = stage2_q.nco.state == SLOT_ARMED && stage2_q.armed_eq_high &&
      stage2_q.armed_eq_low;
  assign late2_start = stage2_q.start_lt_high || (stage2_q.start_eq_high && stage2_q.start_le_low);

  always_comb begin
    stage3_d = '0;
    stage3_d.slot = stage2_q.slot;
    stage3_d.bank = stage2_q.bank;
    stage3_d.ctx_valid = stage2_q.ctx_valid;
    stage3_d.code = stage2_q.cmd.code;
    stage3_d.prompt = stage2_q.prompt;
    stage3_d.prompt_valid = stage2_q.prompt_valid;
    stage3_d.late_chip = stage2_q.late_chip;
    stage3_d.late_valid = stage2_q.late_valid;
    stage3_d.blank = stage2_q.sample.blank;

    stage3_d.arm = cmd2_start && !late2_start;
    stage3_d.go = !cmd2_start && !cmd2_stop && (stage2_q.nco.state == SLOT_RUN || armed2_due);

    {stage3_d.carrier_carry, stage3_d.carrier_sum} =
        {1'b0, stage2_q.nco.carrier_phase} + {1'b0, stage2_q.nco.carrier_word};
    {stage3_d.code_carry, stage3_d.code_sum} =
        {1'b0, stage2_q.nco.code_phase} + {1'b0, stage2_q.nco.code_word};

    // start and stop
    stage3_d.nco = stage2_q.nco;
    if (stage3_d.arm) begin
      stage3_d.nco = '0;
      stage3_d.nco.state = SLOT_ARMED;
      stage3_d.nco.gen = stage2_q.cmd.gen;
      stage3_d.nco.input_sel = stage2_q.cmd.input_sel;
      stage3_d.nco.spacing = (stage2_q.cmd.spacing == 2'd0) ? 2'd1 : stage2_q.cmd.spacing;
      stage3_d.nco.start_count = stage2_q.cmd.start_count;
      stage3_d.nco.carrier_word = stage2_q.cmd.carrier_word;
      stage3_d.nco.code_phase = stage2_q.cmd.code_fraction;
      stage3_d.nco.code_word = stage2_q.cmd.code_word;
      stage3_d.nco.cn0 = stage2_q.cmd.cn0;
      stage3_d.nco.lock = stage2_q.cmd.lock;
    end else if ((cmd2_start && late2_start) || cmd2_stop) begin
      stage3_d.nco.state = SLOT_IDLE;
      stage3_d.nco.gen   = stage2_q.cmd.gen;
    end
  end

  assign mult_i = stage2_q.sample.i;
  assign mult_q = stage2_q.sample.q;
  assign mult_cosine = stage2_q.cosine;
  assign mult_sine = stage2_q.sine;

  // acknowledge every mailbox read
  assign ack_push = valid_q[2] && stage2_q.cmd_valid;
  assign ack_push_data = '{
          slot: stage2_q.slot,
          ack: '{
              channel: BASE_CHANNEL + CHANNEL_W'(stage2_q.slot),
              gen: stage2_q.cmd.gen,
              op: stage2_q.cmd.op,
              late: stage2_q.cmd.op == MBOX_START && late2_start
          }
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_late    <= 1'b0;
      evt_discard <= 1'b0;
    end else begin
      evt_late <= ack_push && ack_push_data.ack.late;
      evt_discard <= ack_push && (stage2_q.cmd.op == MBOX_NONE ||
          (stage2_q.cmd.op == MBOX_UPDATE && !stage2_q.update_ok));
    end
  end

  // stage 3, cycle count and code
  logic cgen_chip;
  logic [CHIP_W-1:0] cgen_index;
  logic cgen_last;
  logic cgen_load;
  logic cgen_advance;
  logic [SLOT_W-1:0] cgen_slot;

  // keep the generator's slot index in range while the stage is empty
  assign cgen_slot = valid_q[3] ? stage3_q.slot : '0;
  assign cgen_load = valid_q[3] && stage3_q.arm;
  assign cgen_advance = valid_q[3] && stage3_q.go && stage3_q.code_carry;

  drn_cgen #(
      .SLOTS(SLOTS)
  ) u_cgen (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (cgen_slot),
      .load   (cgen_load),
      .code   (stage3_q.code),
      .advance(cgen_advance),
      .chip   (cgen_chip),
      .index  (cgen_index),
      .last   (cgen_last)
  );

  always_comb begin
    stage4_d = '0;
    stage4_d.slot = stage3_q.slot;
    stage4_d.bank = stage3_q.bank;
    stage4_d.ctx_valid = stage3_q.ctx_valid;
    stage4_d.arm = stage3_q.arm;
    stage4_d.go = stage3_q.go;
    stage4_d.prompt = stage3_q.prompt;
    stage4_d.prompt_valid = stage3_q.prompt_valid;
    stage4_d.late_chip = stage3_q.late_chip;
    stage4_d.late_valid = stage3_q.late_valid;
    stage4_d.blank = stage3_q.blank;
    stage4_d.carrier_sum = stage3_q.carrier_sum;
    stage4_d.code_sum = stage3_q.code_sum;
    stage4_d.code_carry = stage3_q.code_carry;
    stage4_d.cycles_sum = stage3_q.nco.carrier_cycles + {32{stage3_q.nco.carrier_word[31]}} +
        32'(stage3_q.carrier_carry);
    stage4_d.early = cgen_chip;
    stage4_d.index = cgen_index;
    stage4_d.wrap = stage3_q.go && stage3_q.code_carry && cgen_last;
    stage4_d.mark_epoch = stage3_q.nco.advanced && cgen_index == '0;
    stage4_d.mark_half = stage3_q.nco.advanced && cgen_index == HALF_CHIP;
    stage4_d.nco = stage3_q.nco;
  end

  // stage 4, next context and hand-off
  always_comb begin
    ctx_wdata = stage4_q.nco;
    if (stage4_q.go) begin
      ctx_wdata.state = SLOT_RUN;
      ctx_wdata.carrier_phase = stage4_q.carrier_sum;
      ctx_wdata.carrier_cycles = stage4_q.cycles_sum;
      ctx_wdata.code_phase = stage4_q.code_sum;
      ctx_wdata.epoch = stage4_q.nco.epoch + 32'(stage4_q.wrap);
      ctx_wdata.history = {
        stage4_q.nco.history[HISTORY-2:0],
        drn_corr_tap_t
'{chip: stage4_q.early, epoch: stage4_q.mark_epoch, half: stage4_q.mark_half}
      };
      ctx_wdata.advanced = stage4_q.code_carry;
      if (stage4_q.nco.fill != FILL_W'(HISTORY)) begin
        ctx_wdata.fill = stage4_q.nco.fill + 1'b1;
      end
    end
  end

  assign hand_valid = valid_q[4];
  assign hand_slot = stage4_q.slot;
  assign hand_bank = stage4_q.bank;
  assign hand_go = stage4_q.go;
  assign hand_accum = '{
          ctx_valid: stage4_q.ctx_valid,
          arm: stage4_q.arm,
          blank: stage4_q.blank,
          early: stage4_q.early,
          prompt: stage4_q.prompt,
          prompt_valid: stage4_q.prompt_valid,
          late_chip: stage4_q.late_chip,
          late_valid: stage4_q.late_valid,
          gen: stage4_q.nco.gen,
          epoch: stage4_q.nco.epoch
      };
  assign hand_meas = '{
          gen: stage4_q.nco.gen,
          epoch: stage4_q.nco.epoch,
          index: stage4_q.index,
          code_phase: stage4_q.nco.code_phase,
          carrier_cycles: stage4_q.nco.carrier_cycles,
          carrier_phase: stage4_q.nco.carrier_phase,
          carrier_word: stage4_q.nco.carrier_word,
          cn0: stage4_q.nco.cn0,
          lock: stage4_q.nco.lock
      };
  assign hand_status = '{state: ctx_wdata.state, gen: ctx_wdata.gen, epoch: ctx_wdata.epoch};

`ifndef SYNTHESIS
  // visits of this module's stage 0, counted independently of the stage registers
  logic [4:1] check_valid;
  logic [4:1][SLOT_W-1:0] check_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= '0;
    end else begin
      check_valid <= {check_valid[3:1], visit};
    end
  end

  always_ff @(posedge clk) begin
    check_slot <= {check_slot[3:1], visit_slot};
  end

  // valid bits as the visits of stage 4 would set them
  logic [SLOTS-1:0] check_ctx_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_ctx_valid <= '0;
    end else if (check_valid[4]) begin
      check_ctx_valid[check_slot[4]] <= 1'b1;
    end
  end

  a_cgen_no_load_and_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !(cgen_load && cgen_advance))
  else $error("drn_corr_nco: code generator loaded and advanced together");

  a_cgen_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check_valid[3] || (!cgen_load && !cgen_advance)) &&
      (!check_valid[3] || cgen_slot == check_slot[3]))
  else $error("drn_corr_nco: code generator used outside the slot's stage 3");

  a_ctx_valid_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid == check_ctx_valid)
  else $error("drn_corr_nco: valid bit set outside the slot's stage 4");

  a_ctx_write_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_write == check_valid[4] && (!ctx_write || ctx_write_slot == check_slot[4]))
  else $error("drn_corr_nco: context written outside the slot's stage 4");
`endif

endmodule
