module drn_corr_accum
  import drn_pkg::*;
  import drn_corr_pkg::*;
#(
    parameter logic [CHANNEL_W-1:0] BASE_CHANNEL = '0,
    localparam int unsigned SLOTS = SLOTS_PER_ENGINE
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic           [LO_W-1:0] mult_i,
    input  logic           [LO_W-1:0] mult_q,
    input  logic           [LO_W-1:0] mult_cosine,
    input  logic           [LO_W-1:0] mult_sine,
    input  logic                      dump_stage_valid,
    input  drn_corr_work_t [     8:4] stage_q,
    output drn_corr_work_t [     8:4] stage_d,
    output logic                      dump_valid,
    input  logic                      dump_pop,
    output drn_dump_t                 dump,
    output logic                      evt_dump_drop
);

  localparam logic [$clog2(SLOTS+1)-1:0] COUNT_SLOTS = ($clog2(SLOTS + 1))'(SLOTS);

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

  // stage 4, wipe-off and history
  drn_corr_wipe_t wipe4_i;
  drn_corr_wipe_t wipe4_q;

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
  logic dump6;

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

  always_comb begin
    stage_d[6] = stage_q[6];
    dump6 = stage_q[6].prompt.epoch;
    for (int unsigned which = 0; which < NUM_ACC; which++) begin
      stage_d[6].total[which] = (dump6 ? '0 : drn_corr_sum_t'($signed(acc6[which]))) +
          drn_corr_sum_t'(stage_q[6].contribution[which]);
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

  assign dump_push = dump_stage_valid && stage_q[7].go && stage_q[7].prompt.epoch;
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

  // stage 8, next context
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
  end

`ifndef SYNTHESIS
  a_dump_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_push |-> dump_push_ready && dump_fifo_count < COUNT_SLOTS)
  else $error("drn_corr_accum: dump FIFO overflow");
`endif

endmodule
