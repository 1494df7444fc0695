module drn_corr_nco
  import drn_pkg::*;
  import drn_corr_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 3,
    parameter logic [CHANNEL_W-1:0] BASE_CHANNEL = '0,
    localparam int unsigned SLOTS = SLOTS_PER_ENGINE
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic           [3:2] valid,
    input  drn_corr_work_t [3:1] stage_q,
    input  drn_corr_nco_t        nco_rdata,
    input  drn_corr_acc_t        acc_rdata,
    output drn_corr_work_t [3:1] stage_d,
    output logic                 ack_push,
    output drn_corr_ack_t        ack_push_data,
    output logic                 evt_late,
    output logic                 evt_discard
);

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
  assign ack_push = valid[2] && stage_q[2].cmd_valid;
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

  // stage 3, cycle count and code
  logic cgen_chip;
  logic [CHIP_W-1:0] cgen_index;
  logic cgen_last;
  logic cgen_load;
  logic cgen_advance;
  logic [SLOT_W-1:0] cgen_slot;

  // keep the generator's slot index in range while the stage is empty
  assign cgen_slot = valid[3] ? stage_q[3].slot : '0;
  assign cgen_load = valid[3] && stage_q[3].arm;
  assign cgen_advance = valid[3] && stage_q[3].go && stage_q[3].code_carry;

  drn_cgen #(
      .SLOTS(SLOTS)
  ) u_cgen (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (cgen_slot),
      .load   (cgen_load),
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

`ifndef SYNTHESIS
  a_cgen_no_load_and_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !(cgen_load && cgen_advance))
  else $error("drn_corr_nco: code generator loaded and advanced together");
`endif

endmodule
