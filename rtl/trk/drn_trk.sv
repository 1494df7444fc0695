module drn_trk
  import drn_pkg::*;
  import drn_trk_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input drn_tick_t tick,
    input logic cmd_valid,
    output logic cmd_ready,
    input drn_chan_cmd_t cmd,
    output logic cmd_done_valid,
    output drn_cmd_done_t cmd_done,
    input logic handover_valid,
    output logic handover_ready,
    input drn_handover_t handover,
    output logic research_valid,
    input logic research_ready,
    output drn_research_t research,
    input logic dump_valid,
    output logic dump_ready,
    input drn_dump_t dump,
    output logic mbox_valid,
    output drn_mbox_t mbox,
    input logic [Cfg.num_channels-1:0] mbox_empty,
    input logic mbox_ack_valid,
    input drn_mbox_ack_t mbox_ack,
    output logic sym_valid,
    output drn_symbol_t sym,
    input logic slip_valid,
    input drn_slip_t slip,
    output logic init_valid,
    output drn_chan_init_t init,
    output logic [Cfg.num_channels-1:0][GEN_W-1:0] chan_gen,
    output logic [Cfg.num_channels-1:0] carrier_sense,
    input drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_lock_lost,
    output logic evt_released
);

  localparam int unsigned NUM_CHANNELS = Cfg.num_channels;
  localparam int unsigned ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  trk_cfg_t cfg;
  logic [NUM_COUNTERS-1:0] count_up;
  trk_status_t [NUM_CHANNELS-1:0] status;
  logic [COUNT_W-1:0] now;
  logic awake;

  // channel flops
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen;
  logic [NUM_CHANNELS-1:0] active;
  logic [NUM_CHANNELS-1:0] code_lock;
  logic [NUM_CHANNELS-1:0] phase_lock;
  logic [NUM_CHANNELS-1:0] research_pending;
  logic [NUM_CHANNELS-1:0] loss_pending;
  logic [NUM_CHANNELS-1:0][ATTEMPT_W-1:0] attempts;
  trk_chan_action_t action;
  logic arm_valid;
  logic arm_skip;
  trk_host_wait_t arm;
  trk_done_slot_t seq_done;
  logic ack_done_valid;

  // command inputs
  drn_chan_cmd_t cmd_q;
  logic cmd_q_valid;
  drn_handover_t ho_q;
  logic ho_q_valid;
  logic take_cmd;
  logic take_handover;

  // loop processor
  // channel numbers are range-checked before they become a job, so the top bits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHANNEL_W-1:0] job_channel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic loop_update_start;
  drn_dump_t dump_q;
  logic folded;
  logic [31:0] upd_carrier;
  logic loop_done;
  trk_state_t loop_state;
  logic [31:0] loop_carrier;
  logic [31:0] loop_code_word;
  logic [CN0_W-1:0] loop_cn0;
  logic loop_code_lock;
  logic loop_phase_lock;
  logic signed [ACC_W-1:0] loop_soft_prompt;
  logic loop_loss;

  // handover converter
  logic ho_start;
  logic ho_done;
  logic ho_too_old;
  logic [COUNT_W-1:0] ho_start_count;
  logic [31:0] ho_code_fraction;
  logic signed [FREQ_W-1:0] ho_start_freq;
  logic [31:0] ho_carrier;
  logic [31:0] ho_code_word;

  // loop-state ram
  logic ram_en;
  logic ram_we;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHANNEL_W-1:0] ram_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  trk_state_t ram_wdata;
  trk_state_t ram_rdata;

  // mailbox handshake
  localparam int unsigned FLAGS = 2 ** ADDR_W;

  logic [FLAGS-1:0] mbox_flags;
  logic mbox_ready;

  // the ready is the mailbox flag of the word's own channel, so no path runs through drn_corr and back
  assign mbox_flags = FLAGS'(mbox_empty);
  assign mbox_ready = mbox_flags[mbox.channel[ADDR_W-1:0]];

  function automatic logic [31:0] if_word(logic [INPUT_W-1:0] input_sel);
    return (int'(input_sel) < MAX_INPUTS) ? cfg.if_word[input_sel] : '0;
  endfunction

  drn_trk_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .reg_req (reg_req),
      .reg_rsp (reg_rsp),
      .cfg     (cfg),
      .count_up(count_up),
      .status  (status)
  );

  drn_trk_input u_input (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick          (tick),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd           (cmd),
      .handover_valid(handover_valid),
      .handover_ready(handover_ready),
      .handover      (handover),
      .take_cmd      (take_cmd),
      .take_handover (take_handover),
      .host_done     (cmd_done_valid && cmd_done.host),
      .awake         (awake),
      .now           (now),
      .cmd_q_valid   (cmd_q_valid),
      .cmd_q         (cmd_q),
      .ho_q_valid    (ho_q_valid),
      .ho_q          (ho_q)
  );

  drn_trk_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .now              (now),
      .awake            (awake),
      .cmd_q_valid      (cmd_q_valid),
      .cmd_q            (cmd_q),
      .ho_q_valid       (ho_q_valid),
      .ho_q             (ho_q),
      .take_cmd         (take_cmd),
      .take_handover    (take_handover),
      .research_valid   (research_valid),
      .research_ready   (research_ready),
      .research         (research),
      .dump_valid       (dump_valid),
      .dump_ready       (dump_ready),
      .dump             (dump),
      .mbox_valid       (mbox_valid),
      .mbox_ready       (mbox_ready),
      .mbox             (mbox),
      .sym_valid        (sym_valid),
      .sym              (sym),
      .slip_valid       (slip_valid),
      .slip             (slip),
      .init_valid       (init_valid),
      .init             (init),
      .evt_lock_lost    (evt_lock_lost),
      .evt_released     (evt_released),
      .count_up         (count_up),
      .gen              (gen),
      .active           (active),
      .research_pending (research_pending),
      .loss_pending     (loss_pending),
      .attempts         (attempts),
      .ack_done_valid   (ack_done_valid),
      .action           (action),
      .arm_valid        (arm_valid),
      .arm_skip         (arm_skip),
      .arm              (arm),
      .seq_done         (seq_done),
      .job_channel      (job_channel),
      .loop_update_start(loop_update_start),
      .dump_q           (dump_q),
      .folded           (folded),
      .upd_carrier      (upd_carrier),
      .loop_done        (loop_done),
      .loop_loss        (loop_loss),
      .loop_state       (loop_state),
      .loop_carrier     (loop_carrier),
      .loop_code_word   (loop_code_word),
      .loop_cn0         (loop_cn0),
      .loop_code_lock   (loop_code_lock),
      .loop_phase_lock  (loop_phase_lock),
      .loop_soft_prompt (loop_soft_prompt),
      .ho_start         (ho_start),
      .ho_done          (ho_done),
      .ho_too_old       (ho_too_old),
      .ho_start_count   (ho_start_count),
      .ho_code_fraction (ho_code_fraction),
      .ho_start_freq    (ho_start_freq),
      .ho_carrier       (ho_carrier),
      .ho_code_word     (ho_code_word),
      .ram_en           (ram_en),
      .ram_we           (ram_we),
      .ram_addr         (ram_addr),
      .ram_wdata        (ram_wdata),
      .ram_rdata        (ram_rdata)
  );

  drn_trk_loop u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .update_start (loop_update_start),
      .dump         (dump_q),
      .state_in     (ram_rdata),
      .code_lock_in (code_lock[job_channel[ADDR_W-1:0]]),
      .phase_lock_in(phase_lock[job_channel[ADDR_W-1:0]]),
      .cn0_in       (status[job_channel[ADDR_W-1:0]].cn0),
      .fold         (folded),
      .fold_carrier (upd_carrier),
      .state_out    (loop_state),
      .carrier_word (loop_carrier),
      .code_word    (loop_code_word),
      .cn0          (loop_cn0),
      .code_lock    (loop_code_lock),
      .phase_lock   (loop_phase_lock),
      .soft_prompt  (loop_soft_prompt),
      .loss         (loop_loss),
      .done         (loop_done)
  );

  drn_trk_handover u_handover (
      .clk          (clk),
      .rst_n        (rst_n),
      .code_nominal (cfg.code_nominal),
      .margin       (cfg.ho_margin),
      .spacing      (cfg.ho_spacing),
      .if_word      (if_word(ho_q.input_sel)),
      .now          (now),
      .start        (ho_start),
      .handover     (ho_q),
      .too_old      (ho_too_old),
      .start_count  (ho_start_count),
      .code_fraction(ho_code_fraction),
      .carrier_word (ho_carrier),
      .code_word    (ho_code_word),
      .start_freq   (ho_start_freq),
      .done         (ho_done)
  );

  drn_ram_sp #(
      .T    (trk_state_t),
      .DEPTH(NUM_CHANNELS)
  ) u_state (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr[ADDR_W-1:0]),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  drn_trk_chan #(
      .Cfg(Cfg)
  ) u_chan (
      .clk             (clk),
      .rst_n           (rst_n),
      .max_attempts    (cfg.max_attempts),
      .action          (action),
      .arm_valid       (arm_valid),
      .arm             (arm),
      .arm_skip        (arm_skip),
      .seq_done        (seq_done),
      .mbox_ack_valid  (mbox_ack_valid),
      .mbox_ack        (mbox_ack),
      .slip_valid      (slip_valid),
      .slip            (slip),
      .research_valid  (research_valid),
      .research_ready  (research_ready),
      .research        (research),
      .take_handover   (take_handover),
      .ho_q            (ho_q),
      .ack_done_valid  (ack_done_valid),
      .cmd_done_valid  (cmd_done_valid),
      .cmd_done        (cmd_done),
      .gen             (gen),
      .active          (active),
      .phase_lock      (phase_lock),
      .code_lock       (code_lock),
      .sense           (carrier_sense),
      .research_pending(research_pending),
      .loss_pending    (loss_pending),
      .attempts        (attempts),
      .status          (status)
  );

  assign chan_gen = gen;

`ifndef SYNTHESIS
  a_mbox_flag_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbox_valid |-> 32'(mbox.channel) < NUM_CHANNELS)
  else $error("drn_trk: mailbox word for channel %0d has no empty flag", mbox.channel);
`endif

endmodule
