module drn_trk_seq
  import drn_pkg::*;
  import drn_trk_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the attempt limit, handover spacing and IF words are used here
    input trk_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [COUNT_W-1:0] now,
    input logic awake,
    input logic cmd_q_valid,
    input drn_chan_cmd_t cmd_q,
    input logic ho_q_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the capture fields go to the converter
    input drn_handover_t ho_q,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic take_cmd,
    output logic take_handover,
    output logic research_valid,
    input logic research_ready,
    output drn_research_t research,
    input logic dump_valid,
    output logic dump_ready,
    input drn_dump_t dump,
    output logic mbox_valid,
    input logic mbox_ready,
    output drn_mbox_t mbox,
    output logic sym_valid,
    output drn_symbol_t sym,
    input logic slip_valid,
    input drn_slip_t slip,
    output logic init_valid,
    output drn_chan_init_t init,
    output logic evt_lock_lost,
    output logic evt_released,
    output logic [NUM_COUNTERS-1:0] count_up,
    // channel flops
    input logic [Cfg.num_channels-1:0][GEN_W-1:0] gen,
    input logic [Cfg.num_channels-1:0] active,
    input logic [Cfg.num_channels-1:0] research_pending,
    input logic [Cfg.num_channels-1:0] loss_pending,
    input logic [Cfg.num_channels-1:0][ATTEMPT_W-1:0] attempts,
    input logic ack_done_valid,
    output trk_chan_action_t action,
    output logic arm_valid,
    output logic arm_skip,
    output trk_host_wait_t arm,
    output trk_done_slot_t seq_done,
    // loop processor
    output logic [CHANNEL_W-1:0] job_channel,
    output logic loop_update_start,
    output drn_dump_t dump_q,
    output logic folded,
    output logic [31:0] upd_carrier,
    input logic loop_done,
    input logic loop_loss,
    input trk_state_t loop_state,
    input logic [31:0] loop_carrier,
    input logic [31:0] loop_code_word,
    input logic [CN0_W-1:0] loop_cn0,
    input logic loop_code_lock,
    input logic loop_phase_lock,
    input logic signed [ACC_W-1:0] loop_soft_prompt,
    // handover converter
    output logic ho_start,
    input logic ho_done,
    input logic ho_too_old,
    input logic [COUNT_W-1:0] ho_start_count,
    input logic [31:0] ho_code_fraction,
    input logic signed [FREQ_W-1:0] ho_start_freq,
    input logic [31:0] ho_carrier,
    input logic [31:0] ho_code_word,
    // loop-state ram
    output logic ram_en,
    output logic ram_we,
    output logic [CHANNEL_W-1:0] ram_addr,
    output trk_state_t ram_wdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // a re-search reads the assignment, frequency and last epoch only
    input trk_state_t ram_rdata
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_CHANNELS = Cfg.num_channels;
  localparam int unsigned ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  typedef enum logic [3:0] {
    J_IDLE,
    J_DUMP_READ,
    J_DUMP_RUN,
    J_DUMP_OUT,
    J_HANDOVER,
    J_START,
    J_MAILBOX,
    J_LOSS,
    J_RESEARCH_PICK,
    J_RESEARCH_READ,
    J_RESEARCH_LOW,
    J_RESEARCH_HIGH
  } job_e;

  typedef struct packed {
    logic host;
    logic [INPUT_W-1:0] input_sel;
    logic [PRN_W-1:0] prn;
    drn_code_t code;
    logic [1:0] spacing;
    logic [31:0] carrier_word;
    logic [31:0] code_word;
    logic [COUNT_W-1:0] start_count;
    logic [31:0] code_fraction;
    logic signed [FREQ_W-1:0] freq;
  } start_t;

  logic upd_valid;
  logic [CHANNEL_W-1:0] upd_channel;

  // sequencer
  job_e job;
  start_t start_q;
  drn_mbox_t mbox_q;
  logic job_host;
  logic [INPUT_W-1:0] ho_input;
  logic [PRN_W-1:0] ho_prn;
  drn_code_t ho_code;
  logic signed [FREQ_W-1:0] research_freq;
  logic [COUNT_W-1:0] research_epoch;
  logic research_borrow;

  // sequencer decisions of this cycle
  job_e job_next;
  logic take_dump;
  logic bump;
  logic bump_stop;
  logic bump_start;
  logic [CHANNEL_W-1:0] bump_channel;
  logic loss_take;
  logic research_take;
  logic retire;
  drn_cmd_status_e retire_status;
  logic [CHANNEL_W-1:0] retire_channel;
  trk_done_slot_t seq_done_new;
  logic update_accept;
  logic update_write;
  logic update_loss;
  logic [CHANNEL_W-1:0] loss_channel;
  logic [CHANNEL_W-1:0] research_channel;
  logic mbox_fire;
  logic fail_take;

  // halving search for the lowest request, 0 when there is none
  function automatic logic [CHANNEL_W-1:0] lowest(logic [NUM_CHANNELS-1:0] request);
    logic [127:0] bits128;
    logic [ 63:0] bits64;
    logic [ 31:0] bits32;
    logic [ 15:0] bits16;
    logic [  7:0] bits8;
    // one bit of the last pair never decides the index
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  3:0] bits4;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [  6:0] index;
    bits128 = 128'(request);
    index[6] = ~|bits128[63:0];
    bits64 = index[6] ? bits128[127:64] : bits128[63:0];
    index[5] = ~|bits64[31:0];
    bits32 = index[5] ? bits64[63:32] : bits64[31:0];
    index[4] = ~|bits32[15:0];
    bits16 = index[4] ? bits32[31:16] : bits32[15:0];
    index[3] = ~|bits16[7:0];
    bits8 = index[3] ? bits16[15:8] : bits16[7:0];
    index[2] = ~|bits8[3:0];
    bits4 = index[2] ? bits8[7:4] : bits8[3:0];
    index[1] = ~|bits4[1:0];
    index[0] = ~(index[1] ? bits4[2] : bits4[0]);
    return (request == '0) ? '0 : CHANNEL_W'(index);
  endfunction

  function automatic logic in_range(logic [CHANNEL_W-1:0] channel);
    return 32'(channel) < NUM_CHANNELS;
  endfunction

  // actions on the channel flops
  always_comb begin
    action = '{
        bump: bump,
        bump_start: bump_start,
        bump_channel: bump_channel,
        start_host: start_q.host,
        loss_take: loss_take,
        update_write: update_write,
        update_loss: update_loss,
        job_channel: job_channel,
        cn0: loop_cn0,
        code_lock: loop_code_lock,
        phase_lock: loop_phase_lock,
        research_take: research_take,
        research_channel: research_channel,
        mbox_fire: mbox_fire,
        mbox_channel: mbox_q.channel,
        fail_take: fail_take,
        fail_channel: ho_q.channel,
        fail_status: ho_q.status
    };
    arm_valid = (mbox_fire && job == J_MAILBOX && job_host) || (update_write && folded);
    arm_skip = update_write && folded;
    arm = '{valid: 1'b1, op: mbox_q.op, channel: mbox_q.channel, gen: mbox_q.gen, skip: '0};
  end

  // job selection and sequencer actions
  always_comb begin
    logic [CHANNEL_W-1:0] channel;
    logic dump_fresh;

    job_next = job;
    take_cmd = 1'b0;
    take_handover = 1'b0;
    fail_take = 1'b0;
    take_dump = 1'b0;
    bump = 1'b0;
    bump_stop = 1'b0;
    bump_start = 1'b0;
    bump_channel = job_channel;
    loss_take = 1'b0;
    research_take = 1'b0;
    retire = 1'b0;
    retire_status = CMD_NOT_RUNNING;
    retire_channel = job_channel;
    seq_done_new = '0;
    update_accept = 1'b0;
    update_write = 1'b0;
    update_loss = 1'b0;
    loop_update_start = 1'b0;
    ho_start = 1'b0;
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = job_channel;
    ram_wdata = loop_state;
    count_up = '0;
    loss_channel = job_channel;
    research_channel = job_channel;
    channel = cmd_q.channel;
    dump_fresh = in_range(dump.channel) && active[dump.channel[ADDR_W-1:0]] &&
        dump.gen == gen[dump.channel[ADDR_W-1:0]];

    case (job)
      J_IDLE: begin
        if (seq_done.valid) begin
          job_next = J_IDLE;
        end else if (cmd_q_valid && cmd_q.op == CMD_STOP) begin
          take_cmd = 1'b1;
          if (!in_range(channel)) begin
            seq_done_new = '{
                valid: 1'b1,
                done: '{channel: channel, status: CMD_BAD_CHANNEL, host: 1'b1}
            };
          end else begin
            bump = 1'b1;
            bump_stop = 1'b1;
            bump_channel = channel;
            retire = upd_valid && upd_channel == channel;
            retire_channel = channel;
            job_next = J_MAILBOX;
          end
        end else if (loss_pending != '0) begin
          job_next = J_LOSS;
        end else if (cmd_q_valid && cmd_q.op == CMD_START) begin
          take_cmd = 1'b1;
          if (!in_range(channel)) begin
            seq_done_new = '{
                valid: 1'b1,
                done: '{channel: channel, status: CMD_BAD_CHANNEL, host: 1'b1}
            };
          end else begin
            job_next = J_START;
          end
        end else if (ho_q_valid) begin
          take_handover = 1'b1;
          if (!in_range(
                  ho_q.channel
              ) || ho_q.gen != gen[ho_q.channel[ADDR_W-1:0]] ||
                  (ho_q.status != HO_FOUND && active[ho_q.channel[ADDR_W-1:0]])) begin
            count_up[CNT_HO_DISCARDED] = 1'b1;
            seq_done_new = '{
                valid: 1'b1,
                done: '{channel: ho_q.channel, status: CMD_STALE, host: 1'b0}
            };
          end else if (ho_q.status != HO_FOUND) begin
            fail_take = 1'b1;
          end else begin
            ho_start = 1'b1;
            job_next = J_HANDOVER;
          end
        end else if (cmd_q_valid) begin
          take_cmd = 1'b1;
          if (cmd_q.op == CMD_NONE) begin
            seq_done_new = '{
                valid: 1'b1,
                done: '{channel: channel, status: CMD_OK, host: 1'b1}
            };
          end else if (!in_range(channel)) begin
            seq_done_new = '{
                valid: 1'b1,
                done: '{channel: channel, status: CMD_BAD_CHANNEL, host: 1'b1}
            };
          end else if (!active[channel[ADDR_W-1:0]]) begin
            seq_done_new = '{
                valid: 1'b1,
                done: '{channel: channel, status: CMD_NOT_RUNNING, host: 1'b1}
            };
          end else begin
            update_accept = 1'b1;
          end
        end else if (dump_valid) begin
          take_dump = 1'b1;
          if (dump_fresh) begin
            ram_en   = 1'b1;
            ram_addr = dump.channel;
            job_next = J_DUMP_READ;
          end else begin
            count_up[CNT_STALE_DUMPS] = 1'b1;
          end
        end else if (research_pending != '0 && !research_valid) begin
          job_next = J_RESEARCH_PICK;
        end
      end

      J_LOSS: begin
        bump = 1'b1;
        bump_stop = 1'b1;
        loss_take = 1'b1;
        retire = upd_valid && upd_channel == loss_channel;
        count_up[CNT_LOSSES] = 1'b1;
        job_next = J_MAILBOX;
      end

      J_RESEARCH_PICK: begin
        research_take = 1'b1;
        ram_en = 1'b1;
        job_next = J_RESEARCH_READ;
      end

      J_DUMP_READ: begin
        loop_update_start = 1'b1;
        job_next = J_DUMP_RUN;
      end

      J_DUMP_RUN: begin
        if (loop_done) begin
          ram_en = 1'b1;
          ram_we = 1'b1;
          if (loop_loss) begin
            update_loss = 1'b1;
            job_next = J_IDLE;
          end else begin
            job_next = J_DUMP_OUT;
          end
        end
      end

      J_DUMP_OUT: begin
        // the word was written back when the update ended, so the mailbox flag of drn_corr
        // reaches no RAM enable, and the loop state is held until the next update
        if (mbox_ready) begin
          update_write = 1'b1;
          job_next = J_IDLE;
        end
      end

      J_HANDOVER: begin
        if (ho_done) begin
          if (ho_too_old) begin
            count_up[CNT_HO_TOO_OLD] = 1'b1;
            seq_done_new = '{
                valid: 1'b1,
                done: '{channel: job_channel, status: CMD_STALE, host: 1'b0}
            };
            job_next = J_IDLE;
          end else begin
            job_next = J_START;
          end
        end
      end

      J_START: begin
        bump = 1'b1;
        bump_start = 1'b1;
        retire = upd_valid && upd_channel == job_channel;
        retire_status = CMD_STALE;
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_wdata = '{
            input_sel: start_q.input_sel,
            prn: start_q.prn,
            code: start_q.code,
            spacing: start_q.spacing,
            freq: start_q.freq,
            rate: '0,
            avg_p: '0,
            avg_n: '0,
            lp_d: '0,
            lp_p: '0,
            fl_avg: '0,
            pl_count: '0,
            cl_count: '0,
            fl_count: '0,
            updates: '0,
            pull_count: '0,
            held: 1'b0,
            fll_gate: 1'b0,
            primed: 1'b0,
            soft_amp: '0,
            code_word: start_q.code_word,
            last_epoch: start_q.start_count
        };
        job_next = J_MAILBOX;
      end

      J_MAILBOX: begin
        if (mbox_ready) begin
          job_next = J_IDLE;
        end
      end

      J_RESEARCH_READ: job_next = J_RESEARCH_LOW;
      J_RESEARCH_LOW:  job_next = J_RESEARCH_HIGH;
      J_RESEARCH_HIGH: job_next = J_IDLE;

      default: job_next = J_IDLE;
    endcase

    if (retire) begin
      seq_done_new = '{
          valid: 1'b1,
          done: '{channel: retire_channel, status: retire_status, host: 1'b1}
      };
    end
    if (slip_valid && in_range(
            slip.channel
        ) && active[slip.channel[ADDR_W-1:0]] && slip.gen == gen[slip.channel[ADDR_W-1:0]]) begin
      count_up[CNT_SLIPS] = 1'b1;
    end
    if (loss_take) begin
      if (attempts[loss_channel[ADDR_W-1:0]] >= cfg.max_attempts) begin
        count_up[CNT_RELEASES] = 1'b1;
      end
    end
    // a rejection repeats for the same request, so it releases at once
    if (fail_take &&
        (ho_q.status == HO_REJECTED || attempts[ho_q.channel[ADDR_W-1:0]] >= cfg.max_attempts)) begin
      count_up[CNT_RELEASES] = 1'b1;
    end
  end

  // ready comes from flops only, so no path runs from dump_valid to dump_ready
  logic dump_slot;

  assign dump_slot = awake && job == J_IDLE && !seq_done.valid && !cmd_q_valid && !ho_q_valid &&
      loss_pending == '0;
  assign dump_ready = dump_slot;
  assign mbox_fire = mbox_valid && mbox_ready;

  function automatic logic [31:0] if_word(logic [INPUT_W-1:0] input_sel);
    return (int'(input_sel) < MAX_INPUTS) ? cfg.if_word[input_sel] : '0;
  endfunction

  // sequencer registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job <= J_IDLE;
      job_channel <= '0;
      seq_done <= '0;
      upd_valid <= 1'b0;
      mbox_valid <= 1'b0;
      research_valid <= 1'b0;
      sym_valid <= 1'b0;
      init_valid <= 1'b0;
      evt_lock_lost <= 1'b0;
      evt_released <= 1'b0;
      folded <= 1'b0;
    end else begin
      job <= job_next;
      sym_valid <= 1'b0;
      init_valid <= 1'b0;
      evt_lock_lost <= 1'b0;
      evt_released <= 1'b0;

      if (seq_done_new.valid) begin
        seq_done <= seq_done_new;
      end else if (seq_done.valid && !ack_done_valid) begin
        seq_done <= '0;
      end

      // the lowest pending channel is registered before its job uses it
      if (job == J_IDLE) begin
        if (bump) begin
          job_channel <= bump_channel;
        end else if (job_next == J_LOSS) begin
          job_channel <= lowest(loss_pending);
        end else if (take_cmd) begin
          job_channel <= cmd_q.channel;
        end else if (take_handover) begin
          job_channel <= ho_q.channel;
        end else if (take_dump) begin
          job_channel <= dump.channel;
        end else if (job_next == J_RESEARCH_PICK) begin
          job_channel <= lowest(research_pending);
        end
      end

      if (job == J_DUMP_READ) begin
        folded <= upd_valid && upd_channel == job_channel;
      end

      // pending host update
      if (update_accept) begin
        upd_valid <= 1'b1;
      end else if (retire || (update_write && folded)) begin
        upd_valid <= 1'b0;
      end

      // mailbox
      if (mbox_fire) begin
        mbox_valid <= 1'b0;
      end else if (bump || (job == J_DUMP_RUN && loop_done && !loop_loss)) begin
        mbox_valid <= 1'b1;
      end

      if (update_write) begin
        sym_valid <= 1'b1;
      end
      if (bump_start) begin
        init_valid <= 1'b1;
      end
      if (loss_take) begin
        evt_lock_lost <= 1'b1;
        evt_released  <= attempts[loss_channel[ADDR_W-1:0]] >= cfg.max_attempts;
      end
      if (fail_take) begin
        evt_released <= ho_q.status == HO_REJECTED ||
            attempts[ho_q.channel[ADDR_W-1:0]] >= cfg.max_attempts;
      end

      if (job == J_RESEARCH_HIGH) begin
        research_valid <= 1'b1;
      end else if (research_ready) begin
        research_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update_accept) begin
      upd_channel <= cmd_q.channel;
      upd_carrier <= cmd_q.carrier_word;
    end

    if (take_dump) begin
      dump_q <= dump;
    end
    if (take_handover) begin
      ho_input <= ho_q.input_sel;
      ho_prn   <= ho_q.prn;
      ho_code  <= ho_q.code;
    end
    if (job == J_IDLE) begin
      job_host <= take_cmd;
    end

    // start parameters
    if (job == J_IDLE && take_cmd && cmd_q.op == CMD_START) begin
      start_q <= '{
          host: 1'b1,
          input_sel: cmd_q.input_sel,
          prn: cmd_q.prn,
          code: cmd_q.code,
          spacing: cmd_q.spacing,
          carrier_word: cmd_q.carrier_word,
          code_word: cmd_q.code_word,
          start_count: cmd_q.start_count,
          code_fraction: cmd_q.code_fraction,
          freq: freq_from_word(cmd_q.carrier_word - if_word(cmd_q.input_sel))
      };
    end
    if (job == J_HANDOVER && ho_done) begin
      start_q <= '{
          host: 1'b0,
          input_sel: ho_input,
          prn: ho_prn,
          code: ho_code,
          spacing: cfg.ho_spacing,
          carrier_word: ho_carrier,
          code_word: ho_code_word,
          start_count: ho_start_count,
          code_fraction: ho_code_fraction,
          freq: ho_start_freq
      };
    end

    // mailbox word
    if (!mbox_valid || mbox_fire) begin
      if (bump_stop) begin
        mbox_q <= '{
            op: MBOX_STOP,
            channel: bump_channel,
            gen: gen[bump_channel[ADDR_W-1:0]] + 1'b1,
            default: '0
        };
      end else if (bump_start) begin
        mbox_q <= '{
            op: MBOX_START,
            channel: job_channel,
            gen: gen[job_channel[ADDR_W-1:0]] + 1'b1,
            input_sel: start_q.input_sel,
            code: start_q.code,
            carrier_word: start_q.carrier_word,
            code_word: start_q.code_word,
            start_count: start_q.start_count,
            code_fraction: start_q.code_fraction,
            spacing: start_q.spacing,
            cn0: '0,
            lock: '0
        };
      end else if (job == J_DUMP_RUN && loop_done) begin
        mbox_q <= '{
            op: MBOX_UPDATE,
            channel: job_channel,
            gen: gen[job_channel[ADDR_W-1:0]],
            input_sel: loop_state.input_sel,
            code: loop_state.code,
            carrier_word: loop_carrier,
            code_word: loop_code_word,
            start_count: '0,
            code_fraction: '0,
            spacing: loop_state.spacing,
            cn0: loop_cn0,
            lock: {loop_phase_lock, loop_code_lock}
        };
      end
    end

    if (update_write) begin
      sym <= '{
          channel: job_channel,
          gen: gen[job_channel[ADDR_W-1:0]],
          prompt: loop_soft_prompt,
          lock: {loop_phase_lock, loop_code_lock},
          epoch_count: dump_q.epoch_count
      };
    end

    if (bump_start) begin
      init <= '{
          channel: job_channel,
          gen: gen[job_channel[ADDR_W-1:0]] + 1'b1,
          prn: start_q.prn
      };
    end

    // re-search request, the ram word is registered first
    case (job)
      J_RESEARCH_READ: begin
        research.channel <= job_channel;
        research.gen <= gen[job_channel[ADDR_W-1:0]];
        research.input_sel <= ram_rdata.input_sel;
        research.prn <= ram_rdata.prn;
        research.code <= ram_rdata.code;
        research.centre_phase <= '0;
        research_freq <= ram_rdata.freq;
        research_epoch <= ram_rdata.last_epoch;
      end
      J_RESEARCH_LOW: begin
        research.doppler <= doppler_word(research_freq);
        {research_borrow, research.phase_count[31:0]} <= {1'b0, research_epoch[31:0]} -
            33'(SNAP_GROUP_DELAY);
      end
      J_RESEARCH_HIGH: begin
        research.phase_count[COUNT_W-1:32] <= research_epoch[COUNT_W-1:32] - 32'(research_borrow);
      end
      default: ;
    endcase
  end

  assign mbox = mbox_q;

`ifndef SYNTHESIS
  // disable iff samples the reset at the clock edge, which is intended here
  // verilator lint_off SYNCASYNCNET
  a_mbox_owner :
  assert property (@(posedge clk) disable iff (!rst_n) mbox_valid |-> in_range(
      mbox.channel
  ) && mbox.gen == gen[mbox.channel[ADDR_W-1:0]])
  else $error("drn_trk: mailbox word not from the channel's owner");
  a_mbox_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbox_valid && !mbox_ready |=> mbox_valid && $stable(
      mbox
  ))
  else $error("drn_trk: mailbox word changed while waiting");
  a_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_write |-> now < dump_q.epoch_count + COUNT_W'(SAMPLES_PER_MS))
  else $error("drn_trk: update of channel %0d missed its next epoch", job_channel);
  a_research_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      research_valid && !research_ready |=> research_valid && $stable(
      research
  ))
  else $error("drn_trk: re-search request changed while waiting");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
