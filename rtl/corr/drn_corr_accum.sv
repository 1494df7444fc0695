module drn_corr_accum
  import drn_pkg::*;
  import drn_corr_pkg::*;
#(
    parameter logic [CHANNEL_W-1:0] BASE_CHANNEL = '0,
    localparam int unsigned SLOTS = SLOTS_PER_ENGINE
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic               [  LO_W-1:0]              mult_i,
    input  logic               [  LO_W-1:0]              mult_q,
    input  logic               [  LO_W-1:0]              mult_cosine,
    input  logic               [  LO_W-1:0]              mult_sine,
    input  logic                                         hand_valid,
    input  logic               [SLOT_W-1:0]              hand_slot,
    input  logic                                         hand_bank,
    input  logic                                         hand_go,
    input  drn_corr_accum_in_t                           hand,
    input  logic               [       1:0]              noise,
    input  logic               [       1:0][COUNT_W-1:0] count,
    output logic                                         dump_valid,
    input  logic                                         dump_pop,
    output drn_dump_t                                    dump,
    output logic                                         evt_dump_drop
);

  localparam logic [$clog2(SLOTS+1)-1:0] COUNT_SLOTS = ($clog2(SLOTS + 1))'(SLOTS);

  // stage registers
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic bank;
    logic acc_valid;
    logic arm;
    logic go;
    drn_corr_wipe_t wipe_i;
    drn_corr_wipe_t wipe_q;
    logic early;
    drn_corr_tap_t prompt;
    logic prompt_valid;
    logic late_chip;
    logic late_valid;
    logic blank;
    logic [GEN_W-1:0] gen;
    logic [31:0] epoch;
  } stage5_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic bank;
    logic acc_valid;
    logic arm;
    logic go;
    drn_corr_wipe_t [NUM_ACC-1:0] contribution;
    logic prompt_epoch;
    logic prompt_half;
    logic blank;
    logic [GEN_W-1:0] gen;
    logic [31:0] epoch;
  } stage6_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic bank;
    logic go;
    logic dump;
    drn_corr_sum_t [NUM_ACC-1:0] total;
    logic signed [ACC_W-1:0] ip_half;
    logic signed [ACC_W-1:0] qp_half;
    logic [CHIP_W-1:0] blanked;
    drn_corr_acc_t acc;
    logic [GEN_W-1:0] gen;
    logic [31:0] epoch;
  } stage7_t;

  logic [7:5] valid_q;
  stage5_t stage5_d;
  stage5_t stage5_q;
  stage6_t stage6_d;
  stage6_t stage6_q;
  stage7_t stage7_d;
  stage7_t stage7_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[6:5], hand_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage5_q <= stage5_d;
    stage6_q <= stage6_d;
    stage7_q <= stage7_d;
  end

  // wipe-off products of stage 2, ready in stage 4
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
      .a  (mult_i),
      .b  (mult_cosine),
      .p  (i_cos)
  );

  drn_mult #(
      .A_W   (LO_W),
      .B_W   (LO_W),
      .SIGNED(1'b1)
  ) u_mult_q_sin (
      .clk(clk),
      .a  (mult_q),
      .b  (mult_sine),
      .p  (q_sin)
  );

  drn_mult #(
      .A_W   (LO_W),
      .B_W   (LO_W),
      .SIGNED(1'b1)
  ) u_mult_q_cos (
      .clk(clk),
      .a  (mult_q),
      .b  (mult_cosine),
      .p  (q_cos)
  );

  drn_mult #(
      .A_W   (LO_W),
      .B_W   (LO_W),
      .SIGNED(1'b1)
  ) u_mult_i_sin (
      .clk(clk),
      .a  (mult_i),
      .b  (mult_sine),
      .p  (i_sin)
  );

  // stage 4, wipe-off
  drn_corr_wipe_t wipe4_i;
  drn_corr_wipe_t wipe4_q;

  assign wipe4_i = WIPE_W'($signed(i_cos)) + WIPE_W'($signed(q_sin));
  assign wipe4_q = WIPE_W'($signed(q_cos)) - WIPE_W'($signed(i_sin));

  always_comb begin
    stage5_d = '{
        slot: hand_slot,
        bank: hand_bank,
        acc_valid: hand.ctx_valid,
        arm: hand.arm,
        go: hand_go,
        wipe_i: hand.blank ? '0 : wipe4_i,
        wipe_q: hand.blank ? '0 : wipe4_q,
        early: hand.early,
        prompt: hand.prompt,
        prompt_valid: hand.prompt_valid,
        late_chip: hand.late_chip,
        late_valid: hand.late_valid,
        blank: hand.blank,
        gen: hand.gen,
        epoch: hand.epoch
    };
  end

  // stage 5, tap signs and context read
  function automatic drn_corr_wipe_t tap_value(logic enable, logic chip, drn_corr_wipe_t value);
    drn_corr_wipe_t result;
    if (!enable) begin
      result = '0;
    end else if (chip) begin
      result = -value;
    end else begin
      result = value;
    end
    return result;
  endfunction

  logic noise5;

  assign noise5 = noise[stage5_q.bank];

  always_comb begin
    stage6_d = '0;
    stage6_d.slot = stage5_q.slot;
    stage6_d.bank = stage5_q.bank;
    stage6_d.acc_valid = stage5_q.acc_valid;
    stage6_d.arm = stage5_q.arm;
    stage6_d.go = stage5_q.go;
    stage6_d.prompt_epoch = stage5_q.prompt.epoch;
    stage6_d.prompt_half = stage5_q.prompt.half;
    stage6_d.blank = stage5_q.blank;
    stage6_d.gen = stage5_q.gen;
    stage6_d.epoch = stage5_q.epoch;
    stage6_d.contribution[0] = tap_value(1'b1, stage5_q.early, stage5_q.wipe_i);
    stage6_d.contribution[1] = tap_value(1'b1, stage5_q.early, stage5_q.wipe_q);
    stage6_d.contribution[2] =
        tap_value(stage5_q.prompt_valid, stage5_q.prompt.chip, stage5_q.wipe_i);
    stage6_d.contribution[3] =
        tap_value(stage5_q.prompt_valid, stage5_q.prompt.chip, stage5_q.wipe_q);
    stage6_d.contribution[4] = tap_value(stage5_q.late_valid, stage5_q.late_chip, stage5_q.wipe_i);
    stage6_d.contribution[5] = tap_value(stage5_q.late_valid, stage5_q.late_chip, stage5_q.wipe_q);
    stage6_d.contribution[6] = tap_value(1'b1, noise5, stage5_q.wipe_i);
    stage6_d.contribution[7] = tap_value(1'b1, noise5, stage5_q.wipe_q);
  end

  // accumulator context register file
  logic ctx_read;
  logic [SLOT_W-1:0] ctx_read_slot;
  logic ctx_write;
  logic [SLOT_W-1:0] ctx_write_slot;
  drn_corr_acc_t ctx_wdata;
  drn_corr_acc_t ctx_rdata;

  assign ctx_read = valid_q[5];
  assign ctx_read_slot = stage5_q.slot;
  assign ctx_write = valid_q[7];
  assign ctx_write_slot = stage7_q.slot;

  drn_ram_1r1w #(
      .T    (drn_corr_acc_t),
      .DEPTH(SLOTS),
      .MACRO(1'b1)
  ) u_ctx (
      .clk  (clk),
      .we   (ctx_write),
      .waddr(ctx_write_slot),
      .wdata(ctx_wdata),
      .re   (ctx_read),
      .raddr(ctx_read_slot),
      .rdata(ctx_rdata)
  );

  // stage 6, accumulate
  drn_corr_acc_t acc6;
  logic signed [NUM_ACC-1:0][ACC_W-1:0] acc6_values;
  logic dump6;

  // a start clears the accumulators, and a slot not written since reset reads as zero
  assign acc6 = (stage6_q.acc_valid && !stage6_q.arm) ? ctx_rdata : '0;
  assign acc6_values = {
    acc6.qnoise, acc6.inoise, acc6.ql, acc6.il, acc6.qp, acc6.ip, acc6.qe, acc6.ie
  };
  assign dump6 = stage6_q.prompt_epoch;

  always_comb begin
    stage7_d = '0;
    stage7_d.slot = stage6_q.slot;
    stage7_d.bank = stage6_q.bank;
    stage7_d.go = stage6_q.go;
    stage7_d.dump = dump6;
    stage7_d.acc = acc6;
    stage7_d.gen = stage6_q.gen;
    stage7_d.epoch = stage6_q.epoch;
    for (int unsigned which = 0; which < NUM_ACC; which++) begin
      stage7_d.total[which] = (dump6 ? '0 : drn_corr_sum_t'($signed(acc6_values[which]))) +
          drn_corr_sum_t'(stage6_q.contribution[which]);
    end
    if (dump6) begin
      stage7_d.ip_half = '0;
      stage7_d.qp_half = '0;
    end else if (stage6_q.prompt_half) begin
      stage7_d.ip_half = acc6.ip;
      stage7_d.qp_half = acc6.qp;
    end else begin
      stage7_d.ip_half = acc6.ip_half;
      stage7_d.qp_half = acc6.qp_half;
    end
    if (dump6) begin
      stage7_d.blanked = CHIP_W'(stage6_q.blank);
    end else if (stage6_q.blank && acc6.blanked != BLANK_MAX) begin
      stage7_d.blanked = acc6.blanked + 1'b1;
    end else begin
      stage7_d.blanked = acc6.blanked;
    end
  end

  // stage 7, saturate, write back and dump
  function automatic logic signed [ACC_W-1:0] saturate(drn_corr_sum_t value);
    logic signed [ACC_W-1:0] result;
    if (value > drn_corr_sum_t'(ACC_MAX)) begin
      result = ACC_MAX;
    end else if (value < drn_corr_sum_t'(ACC_MIN)) begin
      result = ACC_MIN;
    end else begin
      result = ACC_W'(value);
    end
    return result;
  endfunction

  drn_corr_acc_t acc7;
  logic dump_push;
  logic dump_push_ready;
  drn_dump_t dump_push_data;
  logic [$clog2(SLOTS+1)-1:0] dump_fifo_count;

  always_comb begin
    acc7.ie = saturate(stage7_q.total[0]);
    acc7.qe = saturate(stage7_q.total[1]);
    acc7.ip = saturate(stage7_q.total[2]);
    acc7.qp = saturate(stage7_q.total[3]);
    acc7.il = saturate(stage7_q.total[4]);
    acc7.ql = saturate(stage7_q.total[5]);
    acc7.inoise = saturate(stage7_q.total[6]);
    acc7.qnoise = saturate(stage7_q.total[7]);
    acc7.ip_half = stage7_q.ip_half;
    acc7.qp_half = stage7_q.qp_half;
    acc7.blanked = stage7_q.blanked;
  end

  assign ctx_wdata = stage7_q.go ? acc7 : stage7_q.acc;

  assign dump_push = valid_q[7] && stage7_q.go && stage7_q.dump;
  assign dump_push_data = '{
          channel: BASE_CHANNEL + CHANNEL_W'(stage7_q.slot),
          gen: stage7_q.gen,
          ie: stage7_q.acc.ie,
          qe: stage7_q.acc.qe,
          ip: stage7_q.acc.ip,
          qp: stage7_q.acc.qp,
          il: stage7_q.acc.il,
          ql: stage7_q.acc.ql,
          inoise: stage7_q.acc.inoise,
          qnoise: stage7_q.acc.qnoise,
          ip_half: stage7_q.acc.ip_half,
          qp_half: stage7_q.acc.qp_half,
          epoch: stage7_q.epoch,
          epoch_count: count[stage7_q.bank],
          blanked: stage7_q.acc.blanked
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

`ifndef SYNTHESIS
  // hand-offs received, counted independently of the stage registers
  logic [3:1] check_valid;
  logic [3:1][SLOT_W-1:0] check_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= '0;
    end else begin
      check_valid <= {check_valid[2:1], hand_valid};
    end
  end

  always_ff @(posedge clk) begin
    check_slot <= {check_slot[2:1], hand_slot};
  end

  a_ctx_read_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_read == check_valid[1] && (!ctx_read || ctx_read_slot == check_slot[1]))
  else $error("drn_corr_accum: accumulators read outside the slot's stage 5");

  a_ctx_write_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_write == check_valid[3] && (!ctx_write || ctx_write_slot == check_slot[3]))
  else $error("drn_corr_accum: accumulators written outside the slot's stage 7");

  a_dump_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_push |-> dump_push_ready && dump_fifo_count < COUNT_SLOTS)
  else $error("drn_corr_accum: dump FIFO overflow");
`endif

endmodule
