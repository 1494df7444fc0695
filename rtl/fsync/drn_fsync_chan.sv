module drn_fsync_chan
  import drn_pkg::*;
  import drn_fsync_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    parameter int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic              [       MISS_W-1:0] miss_limit,
    input  logic              [       MISS_W-1:0] fail_limit,
    input  logic                                  sym_head_valid,
    input  soft_symbol_t                          sym_head,
    output logic                                  sym_pop,
    input  logic                                  init_head_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the PRN matters only to drn_msg
    input  drn_chan_init_t                        init_head,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                  init_pop,
    input  logic                                  result_head_valid,
    input  drn_frame_result_t                     result_head,
    output logic                                  result_pop,
    input  logic                                  view_req,
    input  logic              [    CHANNEL_W-1:0] view_channel,
    output logic                                  view_done,
    output chan_view_t                            view,
    input  logic              [QUEUE_COUNT_W-1:0] queue_count,
    output logic                                  queue_push,
    output ring_entry_t                           queue_entry,
    output logic                                  job_update,
    output logic                                  job_set,
    output logic              [    CHANNEL_W-1:0] job_channel,
    output logic              [  FRAME_SEQ_W-1:0] job_seq,
    output logic                                  slip_valid,
    output drn_slip_t                             slip,
    output logic                                  evt_sync,
    output logic                                  evt_slip,
    output logic                                  count_sync,
    output logic                                  count_slip,
    output logic                                  count_miss_loss,
    output logic                                  count_fail_loss,
    output logic                                  count_stale
);

  localparam int unsigned NUM_CHANNELS = Cfg.num_channels;
  localparam int unsigned CHANNEL_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned DELAY_DEPTH = NUM_CHANNELS * EPOCH_DELAY;
  localparam int unsigned DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam int unsigned STATE_ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam logic [SYMBOL_INDEX_W-1:0] LAST_INDEX = SYMBOL_INDEX_W'(FRAME_SYMBOLS - 1);

  typedef enum logic [1:0] {
    EV_SYM,
    EV_INIT,
    EV_RESULT,
    EV_VIEW
  } event_kind_e;

  typedef struct packed {
    event_kind_e kind;
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic signed [SOFT_W-1:0] value;
    logic [COUNT_W-1:0] epoch;
    logic pass;
  } event_t;

  // decisions prepared from the state word
  typedef struct packed {
    logic [SYNC_SYMBOLS-1:0] history;
    logic match_upright;
    logic match_inverted;
    logic [NUM_CANDIDATES-1:0] candidate_hit;
    logic [NUM_CANDIDATES-1:0] candidate_status;
    logic sync_hit;
    logic status_hit;
    logic start_hit;
    logic end_hit;
    logic clear_hit;
    logic excluded_hit;
    logic warm;
    logic [SYMBOL_INDEX_W-1:0] position;
    logic [SYMBOL_INDEX_W-1:0] new_position;
    logic [FRAME_SEQ_W-1:0] seq_steady;
    logic [FRAME_SEQ_W-1:0] seq_confirm;
    logic [3:0] delay_slot;
  } flags_t;

  function automatic logic [SYMBOL_INDEX_W-1:0] index_minus(input logic [SYMBOL_INDEX_W-1:0] a,
                                                            input int unsigned k);
    return (a >= SYMBOL_INDEX_W'(k)) ? a - SYMBOL_INDEX_W'(k) : a + SYMBOL_INDEX_W'(FRAME_SYMBOLS - k);
  endfunction

  function automatic logic [SYMBOL_INDEX_W-1:0] index_plus(input logic [SYMBOL_INDEX_W-1:0] a,
                                                           input int unsigned k);
    return (a >= SYMBOL_INDEX_W'(FRAME_SYMBOLS - k)) ? a - SYMBOL_INDEX_W'(FRAME_SYMBOLS - k) :
        a + SYMBOL_INDEX_W'(k);
  endfunction

  // the high bits borrow when the low bits wrapped since the stored epoch
  function automatic logic [COUNT_W-1:0] rebuild_epoch(input logic [COUNT_W-1:0] now,
                                                       input logic [EPOCH_LOW_W-1:0] low);
    logic borrow;
    borrow = low > now[EPOCH_LOW_W-1:0];
    return {now[COUNT_W-1:EPOCH_LOW_W] - (COUNT_W - EPOCH_LOW_W)'(borrow), low};
  endfunction

  function automatic logic limit_reached(input logic [MISS_W-1:0] count,
                                         input logic [MISS_W-1:0] limit);
    return count >= ((limit == '0) ? MISS_W'(1) : limit);
  endfunction

  function automatic logic [MISS_W-1:0] saturating_increment(input logic [MISS_W-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // channel generations
  logic [NUM_CHANNELS-1:0] started;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] generation;

  // pipeline registers
  logic s1_valid;
  event_t s1_event;
  logic s2_valid;
  event_t s2_event;
  chan_state_t s2_state;
  flags_t s2_flags;

  // issue
  logic view_in_flight;
  logic queue_room;
  logic issue;
  event_t issue_event;
  logic issue_view;

  function automatic logic busy(input logic [CHANNEL_W-1:0] channel, input logic v1,
                                input logic [CHANNEL_W-1:0] c1, input logic v2,
                                input logic [CHANNEL_W-1:0] c2);
    return (v1 && c1 == channel) || (v2 && c2 == channel);
  endfunction

  assign queue_room = (32'(queue_count) + 32'(s1_valid && s1_event.kind == EV_SYM)
      + 32'(s2_valid && s2_event.kind == EV_SYM)) < QUEUE_DEPTH;

  always_comb begin
    issue = 1'b0;
    issue_view = 1'b0;
    issue_event = '0;
    sym_pop = 1'b0;
    init_pop = 1'b0;
    result_pop = 1'b0;
    if (view_req && !view_in_flight && !busy(
            view_channel, s1_valid, s1_event.channel, s2_valid, s2_event.channel
        )) begin
      issue = 1'b1;
      issue_view = 1'b1;
      issue_event.kind = EV_VIEW;
      issue_event.channel = view_channel;
    end else if (init_head_valid && !busy(
            init_head.channel, s1_valid, s1_event.channel, s2_valid, s2_event.channel
        )) begin
      issue = 1'b1;
      init_pop = 1'b1;
      issue_event.kind = EV_INIT;
      issue_event.channel = init_head.channel;
      issue_event.gen = init_head.gen;
    end else if (!init_head_valid && result_head_valid && !busy(
            result_head.channel, s1_valid, s1_event.channel, s2_valid, s2_event.channel
        )) begin
      issue = 1'b1;
      result_pop = 1'b1;
      issue_event.kind = EV_RESULT;
      issue_event.channel = result_head.channel;
      issue_event.gen = result_head.gen;
      issue_event.pass = result_head.pass;
    end else if (!init_head_valid && sym_head_valid && queue_room && !busy(
            sym_head.channel, s1_valid, s1_event.channel, s2_valid, s2_event.channel
        )) begin
      issue = 1'b1;
      sym_pop = 1'b1;
      issue_event.kind = EV_SYM;
      issue_event.channel = sym_head.channel;
      issue_event.gen = sym_head.gen;
      issue_event.value = sym_head.value;
      issue_event.epoch = sym_head.epoch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= '0;
      view_in_flight <= 1'b0;
    end else begin
      if (init_pop) begin
        started[CHANNEL_INDEX_W'(init_head.channel)] <= 1'b1;
      end
      if (issue_view) begin
        view_in_flight <= 1'b1;
      end else if (view_done) begin
        view_in_flight <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init_pop) begin
      generation[CHANNEL_INDEX_W'(init_head.channel)] <= init_head.gen;
    end
  end

  // state and epoch delay RAMs
  chan_state_t state_rdata;
  logic state_we;
  chan_state_t state_wdata;
  logic [EPOCH_LOW_W-1:0] delay_rdata;
  logic delay_re;
  logic [DELAY_ADDR_W-1:0] delay_raddr;
  logic delay_we;
  logic [DELAY_ADDR_W-1:0] delay_waddr;

  drn_ram_1r1w #(
      .T    (chan_state_t),
      .DEPTH(NUM_CHANNELS)
  ) u_state (
      .clk  (clk),
      .we   (state_we),
      .waddr(STATE_ADDR_W'(s2_event.channel)),
      .wdata(state_wdata),
      .re   (issue),
      .raddr(STATE_ADDR_W'(issue_event.channel)),
      .rdata(state_rdata)
  );

  drn_ram_1r1w #(
      .T    (logic [EPOCH_LOW_W-1:0]),
      .DEPTH(DELAY_DEPTH)
  ) u_delay (
      .clk  (clk),
      .we   (delay_we),
      .waddr(delay_waddr),
      .wdata(s2_event.epoch[EPOCH_LOW_W-1:0]),
      .re   (delay_re),
      .raddr(delay_raddr),
      .rdata(delay_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_event <= issue_event;
    end
  end

  // compare state word with symbol
  chan_state_t s1_state;
  flags_t s1_flags;
  logic [SYMBOL_INDEX_W-1:0] s1_index;
  logic [LAP_W-1:0] s1_lap;
  logic [SYMBOL_INDEX_W-1:0] s1_minus12;
  // only the word part of these is compared
  // verilator lint_off UNUSEDSIGNAL
  logic [SYMBOL_INDEX_W-1:0] s1_frame_end;
  logic [SYMBOL_INDEX_W-1:0] s1_codeword_start;
  // verilator lint_on UNUSEDSIGNAL
  logic [3:0] s1_slot;

  assign s1_state = state_rdata;
  assign s1_index = s1_state.index;
  assign s1_lap = s1_state.lap;
  assign s1_minus12 = index_minus(s1_index, CODEWORD_OFFSET - SYNC_SYMBOLS);
  assign s1_frame_end = index_minus(s1_state.sync_index, SYNC_SYMBOLS);
  assign s1_codeword_start = index_plus(s1_state.sync_index, CODEWORD_OFFSET - SYNC_SYMBOLS + 1);

  // 1,000 is 8 modulo 16, so the lap parity picks the half of the delay line
  assign s1_slot = s1_index[3:0] + {s1_lap[0], 3'b000};

  always_comb begin
    s1_flags = '0;
    s1_flags.history = {s1_state.history[SYNC_SYMBOLS-2:0], s1_event.value[SOFT_W-1]};
    s1_flags.match_upright = s1_flags.history == SYNC_PATTERN;
    s1_flags.match_inverted = s1_flags.history == ~SYNC_PATTERN;
    for (int unsigned c = 0; c < NUM_CANDIDATES; c++) begin
      s1_flags.candidate_hit[c] = s1_state.candidates[c].valid
          && s1_state.candidates[c].index == s1_index;
      s1_flags.candidate_status[c] = s1_state.candidates[c].valid
          && s1_state.candidates[c].index == s1_minus12;
    end
    s1_flags.position = index_minus(s1_state.sync_index, SYNC_SYMBOLS - 1);
    s1_flags.new_position = index_minus(s1_index, SYNC_SYMBOLS - 1);
    s1_flags.sync_hit = s1_state.sync_index == s1_index;
    s1_flags.status_hit = s1_state.sync_index == s1_minus12;
    s1_flags.start_hit = s1_flags.position == s1_index;
    s1_flags.end_hit = s1_index[2:0] == 3'b111 && s1_frame_end[9:3] == s1_index[9:3];
    s1_flags.clear_hit = s1_index[2:0] == 3'b111 && s1_codeword_start[9:3] == s1_index[9:3];
    s1_flags.excluded_hit = s1_state.excluded && s1_state.excluded_index == s1_index;
    s1_flags.warm = s1_lap != '0 || s1_index >= SYMBOL_INDEX_W'(SYNC_SYMBOLS - 1);
    s1_flags.seq_steady = (s1_flags.position == '0) ? s1_lap : s1_lap - 1'b1;
    s1_flags.seq_confirm = (s1_index >= SYMBOL_INDEX_W'(SYNC_SYMBOLS - 1)) ? s1_lap - 1'b1 :
        s1_lap - LAP_W'(2);
    s1_flags.delay_slot = s1_slot;
  end

  assign delay_re = s1_valid && s1_event.kind == EV_SYM;
  assign delay_raddr = DELAY_ADDR_W'({s1_event.channel, s1_slot + 4'd1});

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_event <= s1_event;
      s2_state <= s1_state;
      s2_flags <= s1_flags;
    end
  end

  // decide and write back
  logic current;
  chan_state_t next_state;
  drn_job_t job;
  logic job_valid;
  logic slip_now;
  logic sync_now;
  logic miss_loss_now;
  logic fail_loss_now;
  logic stale_now;
  logic [STATUS_SYMBOLS-1:0] status_bits;
  logic [NUM_CANDIDATES-1:0] confirm_hit;
  logic [NUM_CANDIDATES-1:0] free_slots;
  logic [MISS_W-1:0] missed_next;
  logic [MISS_W-1:0] failed_next;
  logic open_candidate;
  logic opened;
  // verilator lint_off UNUSEDSIGNAL
  // the valid bit and ring index of the confirmed candidate are known already
  candidate_t confirmed;
  // verilator lint_on UNUSEDSIGNAL

  assign current = started[CHANNEL_INDEX_W'(s2_event.channel)] && generation[CHANNEL_INDEX_W'(s2_event.channel)] == s2_event.gen;
  assign status_bits = s2_flags.history[STATUS_SYMBOLS-1:0];
  assign missed_next = saturating_increment(s2_state.missed);
  assign failed_next = saturating_increment(s2_state.failed);

  always_comb begin
    for (int unsigned c = 0; c < NUM_CANDIDATES; c++) begin
      confirm_hit[c] = s2_flags.candidate_hit[c] && (s2_state.candidates[c].polarity ?
          s2_flags.match_inverted : s2_flags.match_upright);
    end
  end

  always_comb begin
    confirmed = '0;
    for (int unsigned c = 0; c < NUM_CANDIDATES; c++) begin
      if (confirm_hit[c]) begin
        confirmed = s2_state.candidates[c];
      end
    end
  end

  always_comb begin
    next_state = s2_state;
    job = '0;
    job_valid = 1'b0;
    slip_now = 1'b0;
    sync_now = 1'b0;
    miss_loss_now = 1'b0;
    fail_loss_now = 1'b0;
    stale_now = 1'b0;
    state_we = 1'b0;
    free_slots = '0;
    open_candidate = 1'b0;
    opened = 1'b0;

    job.channel = s2_event.channel;
    job.gen = s2_event.gen;

    unique case (s2_event.kind)
      EV_INIT: begin
        next_state = '0;
        state_we   = s2_valid;
      end

      EV_RESULT: begin
        if (current && s2_state.synced) begin
          state_we = s2_valid;
          if (s2_event.pass) begin
            next_state.failed = '0;
          end else if (limit_reached(failed_next, fail_limit)) begin
            next_state.synced = 1'b0;
            next_state.missed = '0;
            next_state.failed = '0;
            next_state.excluded = 1'b1;
            next_state.excluded_index = s2_state.sync_index;
            fail_loss_now = s2_valid;
          end else begin
            next_state.failed = failed_next;
          end
        end
      end

      EV_SYM: begin
        stale_now = s2_valid && !current;
        state_we = s2_valid && current;

        // ring position and history
        next_state.index = (s2_state.index == LAST_INDEX) ? '0 : s2_state.index + 1'b1;
        next_state.lap = s2_state.lap + LAP_W'(s2_state.index == LAST_INDEX);
        next_state.history = s2_flags.history;
        if (s2_state.index[2:0] != 3'b111) begin
          next_state.staging[s2_state.index[2:0]] = s2_event.value;
        end

        if (s2_state.synced) begin
          if (s2_flags.status_hit) begin
            next_state.status = status_bits ^ {STATUS_SYMBOLS{s2_state.polarity}};
          end
          if (s2_flags.start_hit) begin
            next_state.epoch_prev  = s2_state.epoch_start;
            next_state.epoch_start = s2_event.epoch[EPOCH_LOW_W-1:0];
          end

          // the job leaves after the next frame has started when P mod 8 is 1 to 6
          if (s2_flags.end_hit) begin
            job_valid = 1'b1;
            job.seq = s2_flags.seq_steady;
            job.position = s2_flags.position;
            job.polarity = s2_state.polarity;
            job.status = s2_state.status;
            job.rx_count = rebuild_epoch(
              s2_event.epoch,
              (s2_flags.position[2:0] != 3'd0 && s2_flags.position[2:0] != 3'd7) ?
                s2_state.epoch_prev : s2_state.epoch_start
            );
          end

          if (s2_flags.sync_hit) begin
            if (s2_state.polarity ? s2_flags.match_inverted : s2_flags.match_upright) begin
              next_state.missed = '0;
            end else if (s2_state.polarity ? s2_flags.match_upright : s2_flags.match_inverted) begin
              next_state.polarity = !s2_state.polarity;
              next_state.missed = '0;
              slip_now = s2_valid && current;
            end else if (limit_reached(missed_next, miss_limit)) begin
              next_state.synced = 1'b0;
              next_state.missed = '0;
              next_state.failed = '0;
              miss_loss_now = s2_valid && current;
            end else begin
              next_state.missed = missed_next;
            end
          end
        end else begin
          for (int unsigned c = 0; c < NUM_CANDIDATES; c++) begin
            if (s2_flags.candidate_status[c]) begin
              next_state.candidates[c].status = status_bits
                  ^ {STATUS_SYMBOLS{s2_state.candidates[c].polarity}};
            end
          end

          if (confirm_hit != '0) begin
            next_state.synced = 1'b1;
            next_state.polarity = confirmed.polarity;
            next_state.sync_index = s2_state.index;
            next_state.missed = '0;
            next_state.failed = '0;
            next_state.candidates = '0;
            next_state.epoch_prev = confirmed.epoch;
            next_state.epoch_start = delay_rdata;
            sync_now = s2_valid && current;
            job_valid = 1'b1;
            job.seq = s2_flags.seq_confirm;
            job.position = s2_flags.new_position;
            job.polarity = confirmed.polarity;
            job.status = confirmed.status;
            job.rx_count = rebuild_epoch(s2_event.epoch, confirmed.epoch);
          end else begin
            for (int unsigned c = 0; c < NUM_CANDIDATES; c++) begin
              if (s2_flags.candidate_hit[c]) begin
                next_state.candidates[c].valid = 1'b0;
              end
              free_slots[c] = !next_state.candidates[c].valid;
            end
            open_candidate = (s2_flags.match_upright || s2_flags.match_inverted)
                && s2_flags.warm && !s2_flags.excluded_hit;
            for (int unsigned c = 0; c < NUM_CANDIDATES; c++) begin
              if (open_candidate && !opened && free_slots[c]) begin
                opened = 1'b1;
                next_state.candidates[c].valid = 1'b1;
                next_state.candidates[c].polarity = s2_flags.match_inverted;
                next_state.candidates[c].index = s2_state.index;
                next_state.candidates[c].status = '0;
                next_state.candidates[c].epoch = delay_rdata;
              end
            end
          end
        end
      end

      default: begin
      end
    endcase
  end

  assign state_wdata = next_state;
  assign delay_we = s2_valid && s2_event.kind == EV_SYM && current;
  assign delay_waddr = DELAY_ADDR_W'({s2_event.channel, s2_flags.delay_slot});

  // ring queue
  always_comb begin
    queue_entry = '0;
    queue_entry.write = s2_state.index[2:0] == 3'b111;
    queue_entry.channel = s2_event.channel;
    queue_entry.word = s2_state.index[SYMBOL_INDEX_W-1:3];
    queue_entry.data = {s2_event.value, s2_state.staging};
    queue_entry.job_valid = job_valid;
    queue_entry.job = job;
  end

  assign queue_push = s2_valid && s2_event.kind == EV_SYM && current
      && (queue_entry.write || job_valid);

  // a new job wins over the clear of the previous one
  always_comb begin
    job_update = 1'b0;
    job_set = 1'b0;
    job_channel = s2_event.channel;
    job_seq = job.seq;
    if (s2_valid && s2_event.kind == EV_INIT) begin
      job_update = 1'b1;
    end else if (s2_valid && s2_event.kind == EV_SYM && current) begin
      if (job_valid) begin
        job_update = 1'b1;
        job_set = 1'b1;
      end else if (s2_flags.clear_hit) begin
        job_update = 1'b1;
      end
    end
  end

  // register view
  assign view_done = s2_valid && s2_event.kind == EV_VIEW;

  always_comb begin
    view = '0;
    if (started[CHANNEL_INDEX_W'(s2_event.channel)]) begin
      view.started  = 1'b1;
      view.synced   = s2_state.synced;
      view.polarity = s2_state.polarity;
      view.excluded = s2_state.excluded;
      for (int unsigned c = 0; c < NUM_CANDIDATES; c++) begin
        view.candidates = view.candidates + 3'(s2_state.candidates[c].valid);
      end
      view.missed   = s2_state.missed;
      view.failed   = s2_state.failed;
      view.position = s2_flags.position;
    end
  end

  // outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_valid <= 1'b0;
      evt_slip   <= 1'b0;
      evt_sync   <= 1'b0;
    end else begin
      slip_valid <= slip_now;
      evt_slip   <= slip_now;
      evt_sync   <= sync_now;
    end
  end

  always_ff @(posedge clk) begin
    if (slip_now) begin
      slip.channel <= s2_event.channel;
      slip.gen <= s2_event.gen;
    end
  end

  assign count_sync = sync_now;
  assign count_slip = slip_now;
  assign count_miss_loss = miss_loss_now;
  assign count_fail_loss = fail_loss_now;
  assign count_stale = stale_now;

`ifndef SYNTHESIS
  logic [NUM_CANDIDATES-1:0] s2_open;
  always_comb begin
    for (int unsigned c = 0; c < NUM_CANDIDATES; c++) begin
      s2_open[c] = next_state.candidates[c].valid;
    end
  end

  a_pipeline_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s2_valid |-> s1_event.channel != s2_event.channel)
  else $error("drn_fsync_chan: one channel twice in the pipeline");
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!sym_pop || sym_head_valid) && (!init_pop || init_head_valid)
      && (!result_pop || result_head_valid))
  else $error("drn_fsync_chan: pop from an empty FIFO");
  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sym_pop, init_pop, result_pop, issue_view}
  ))
  else $error("drn_fsync_chan: two events issued");
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH))
  else $error("drn_fsync_chan: ring queue overflow");
  // four slots bound the count, so check that no two slots hold one ring index
  logic distinct_candidates;
  always_comb begin
    distinct_candidates = 1'b1;
    for (int unsigned a = 0; a < NUM_CANDIDATES; a++) begin
      for (int unsigned b = a + 1; b < NUM_CANDIDATES; b++) begin
        if (s2_open[a] && s2_open[b]
            && next_state.candidates[a].index == next_state.candidates[b].index) begin
          distinct_candidates = 1'b0;
        end
      end
    end
  end

  a_four_candidates :
  assert property (@(posedge clk) disable iff (!rst_n) state_we |-> $countones(
      s2_open
  ) <= NUM_CANDIDATES && distinct_candidates)
  else $error("drn_fsync_chan: candidates exceed four slots or share a ring index");
  a_no_candidates_synced :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_we && next_state.synced |-> s2_open == '0)
  else $error("drn_fsync_chan: candidate open while synced");
  a_one_confirm :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> $onehot0(
      s2_flags.candidate_hit
  ))
  else $error("drn_fsync_chan: two candidates at one ring index");
  a_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_event.channel < CHANNEL_W'(NUM_CHANNELS))
  else $error("drn_fsync_chan: channel out of range");
`endif

endmodule
