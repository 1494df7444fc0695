module drn_trk_chan
  import drn_pkg::*;
  import drn_trk_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic [ATTEMPT_W-1:0] max_attempts,
    input trk_chan_action_t action,
    input logic arm_valid,
    input trk_host_wait_t arm,
    input logic arm_skip,
    input trk_done_slot_t seq_done,
    input logic mbox_ack_valid,
    input drn_mbox_ack_t mbox_ack,
    input logic slip_valid,
    input drn_slip_t slip,
    input logic research_valid,
    input logic research_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the channel and generation of a request or record are used here
    input drn_research_t research,
    input logic take_handover,
    input drn_handover_t ho_q,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ack_done_valid,
    output logic cmd_done_valid,
    output drn_cmd_done_t cmd_done,
    output logic [Cfg.num_channels-1:0][GEN_W-1:0] gen,
    output logic [Cfg.num_channels-1:0] active,
    output logic [Cfg.num_channels-1:0] phase_lock,
    output logic [Cfg.num_channels-1:0] code_lock,
    output logic [Cfg.num_channels-1:0] sense,
    output logic [Cfg.num_channels-1:0] research_pending,
    output logic [Cfg.num_channels-1:0] loss_pending,
    output logic [Cfg.num_channels-1:0][ATTEMPT_W-1:0] attempts,
    output trk_status_t [Cfg.num_channels-1:0] status
);

  localparam int unsigned NUM_CHANNELS = Cfg.num_channels;
  localparam int unsigned ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  logic [NUM_CHANNELS-1:0][CN0_W-1:0] cn0;
  logic [NUM_CHANNELS-1:0][1:0] outstanding;
  trk_host_wait_t host_wait;
  trk_done_slot_t ack_done;
  logic ack_in_range;
  logic ack_late;
  logic ack_host_match;
  logic ack_host_done;
  logic [1:0] wait_skip;

  // acknowledges
  assign ack_in_range = mbox_ack_valid && 32'(mbox_ack.channel) < NUM_CHANNELS;
  assign ack_late = ack_in_range && mbox_ack.op == MBOX_START && mbox_ack.late &&
      mbox_ack.gen == gen[mbox_ack.channel[ADDR_W-1:0]] &&
      !(action.bump && action.bump_channel == mbox_ack.channel);
  assign ack_host_match = host_wait.valid && ack_in_range && mbox_ack.channel == host_wait.channel;
  assign ack_host_done = ack_host_match && host_wait.skip == '0 &&
      mbox_ack.op == host_wait.op && mbox_ack.gen == host_wait.gen;
  assign ack_done_valid = ack_done.valid;

  always_comb begin
    ack_done = '0;
    if (ack_host_done) begin
      ack_done.valid = 1'b1;
      ack_done.done.channel = host_wait.channel;
      ack_done.done.host = 1'b1;
      ack_done.done.status = (host_wait.op == MBOX_START && mbox_ack.late) ? CMD_START_LATE : CMD_OK;
    end else if (ack_late) begin
      ack_done.valid = 1'b1;
      ack_done.done.channel = mbox_ack.channel;
      ack_done.done.host = 1'b0;
      ack_done.done.status = CMD_START_LATE;
    end
  end

  // unacknowledged words of the channel, less one that is acknowledged now
  always_comb begin
    wait_skip = outstanding[arm.channel[ADDR_W-1:0]];
    if (ack_in_range && mbox_ack.channel == arm.channel && wait_skip != '0) begin
      wait_skip = wait_skip - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wait <= '0;
      cmd_done_valid <= 1'b0;
      cmd_done <= '0;
    end else begin
      cmd_done_valid <= ack_done.valid || seq_done.valid;
      cmd_done <= ack_done.valid ? ack_done.done : seq_done.done;

      if (ack_host_done) begin
        host_wait.valid <= 1'b0;
      end else if (ack_host_match && host_wait.skip != '0) begin
        host_wait.skip <= host_wait.skip - 1'b1;
      end

      if (arm_valid) begin
        host_wait <= arm;
        host_wait.valid <= 1'b1;
        host_wait.skip <= arm_skip ? wait_skip : '0;
      end
    end
  end

  // channel flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen <= '0;
      active <= '0;
      code_lock <= '0;
      phase_lock <= '0;
      sense <= '0;
      research_pending <= '0;
      loss_pending <= '0;
      attempts <= '0;
      cn0 <= '0;
      outstanding <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (action.bump && 32'(action.bump_channel) == c) begin
          gen[c] <= gen[c] + 1'b1;
          active[c] <= action.bump_start;
          code_lock[c] <= 1'b0;
          phase_lock[c] <= 1'b0;
          loss_pending[c] <= 1'b0;
          research_pending[c] <= 1'b0;
          cn0[c] <= '0;
          if (action.bump_start) begin
            sense[c] <= 1'b0;
            if (action.start_host) begin
              attempts[c] <= '0;
            end
          end
          if (action.loss_take && attempts[c] < max_attempts) begin
            attempts[c] <= attempts[c] + 1'b1;
            research_pending[c] <= 1'b1;
          end
        end

        if (32'(action.job_channel) == c && (action.update_write || action.update_loss)) begin
          cn0[c] <= action.cn0;
          code_lock[c] <= action.code_lock;
          phase_lock[c] <= action.phase_lock;
          if (action.phase_lock && !phase_lock[c]) begin
            attempts[c] <= '0;
          end
        end
        if (32'(action.job_channel) == c && action.update_loss) begin
          active[c] <= 1'b0;
          loss_pending[c] <= 1'b1;
        end
        if (action.research_take && 32'(action.research_channel) == c) begin
          research_pending[c] <= 1'b0;
        end
        if (action.fail_take && 32'(action.fail_channel) == c && action.fail_status != HO_REJECTED &&
            attempts[c] < max_attempts) begin
          attempts[c] <= attempts[c] + 1'b1;
          research_pending[c] <= 1'b1;
        end

        if (ack_late && 32'(mbox_ack.channel) == c) begin
          active[c] <= 1'b0;
          if (!ack_host_done) begin
            loss_pending[c] <= 1'b1;
          end
        end

        if (slip_valid && 32'(slip.channel) == c && active[c] && slip.gen == gen[c]) begin
          sense[c] <= !sense[c];
        end

        outstanding[c] <= outstanding[c] + 2'((action.mbox_fire && 32'(action.mbox_channel) == c)) -
            2'((ack_in_range && 32'(mbox_ack.channel) == c));
      end
    end
  end

  // re-search outcome and release
  drn_ho_status_e [NUM_CHANNELS-1:0] outcome;
  logic [NUM_CHANNELS-1:0] released;
  logic [NUM_CHANNELS-1:0] research_waiting;
  logic research_accept;
  logic record_take;

  assign research_accept = research_valid && research_ready && 32'(research.channel) < NUM_CHANNELS;
  assign record_take = take_handover && 32'(ho_q.channel) < NUM_CHANNELS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome <= '{default: HO_FOUND};
      released <= '0;
      research_waiting <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (action.bump_start && 32'(action.bump_channel) == c) begin
          outcome[c]  <= HO_FOUND;
          released[c] <= 1'b0;
        end
        if (action.loss_take && 32'(action.bump_channel) == c && attempts[c] >= max_attempts) begin
          released[c] <= 1'b1;
        end
        if (action.fail_take && 32'(action.fail_channel) == c) begin
          outcome[c] <= action.fail_status;
          if (action.fail_status == HO_REJECTED || attempts[c] >= max_attempts) begin
            released[c] <= 1'b1;
          end
        end

        // a command or loss changes the generation, so it wins over an acceptance
        if (action.bump && 32'(action.bump_channel) == c) begin
          research_waiting[c] <= 1'b0;
        end else if (research_accept && 32'(research.channel) == c && research.gen == gen[c]) begin
          research_waiting[c] <= 1'b1;
        end else if (record_take && 32'(ho_q.channel) == c && ho_q.gen == gen[c]) begin
          research_waiting[c] <= 1'b0;
        end
      end
    end
  end

  // status view
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      status[c] = '{
          gen: gen[c],
          active: active[c],
          code_lock: code_lock[c],
          phase_lock: phase_lock[c],
          sense: sense[c],
          attempts: attempts[c],
          cn0: cn0[c],
          research: research_pending[c],
          loss: loss_pending[c],
          outcome: outcome[c],
          released: released[c],
          research_waiting: research_waiting[c]
      };
    end
  end

`ifndef SYNTHESIS
  // disable iff samples the reset at the clock edge, which is intended here
  // verilator lint_off SYNCASYNCNET
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_in_range |-> outstanding[mbox_ack.channel[ADDR_W-1:0]] != '0)
  else $error("drn_trk_chan: acknowledge without a mailbox word");
  a_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid |-> !host_wait.valid || ack_host_done)
  else $error("drn_trk_chan: second host command armed while one is waiting");
  a_waiting_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) (research_waiting & active) == '0)
  else $error("drn_trk_chan: re-search outstanding on a running channel");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
