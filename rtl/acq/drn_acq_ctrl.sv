module drn_acq_ctrl
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    localparam int unsigned LANES = Cfg.num_lanes,
    localparam int unsigned LANE_W = $clog2(LANES)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // ages need the count only, and the scale fields of cfg belong to the datapath
    input  drn_tick_t                    tick,
    input  acq_cfg_t                     cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         abort,
    input  logic                         job_valid,
    output logic                         job_pop,
    input  acq_job_t                     job,
    output logic                         cap_req_valid,
    input  logic                         cap_req_ready,
    output drn_cap_req_t                 cap_req,
    output logic                         cap_abort,
    input  logic                         cap_done,
    input  drn_cap_rsp_t                 cap_rsp,
    output logic                         replay_req_valid,
    input  logic                         replay_req_ready,
    output drn_replay_req_t              replay_req,
    output logic                         handover_valid,
    input  logic                         handover_ready,
    output drn_handover_t                handover,
    output logic                         evt_done,
    output logic                         evt_handover,
    output logic                         busy,
    output logic                         result_write,
    output acq_result_t                  result,
    output logic                         search_start,
    output logic                         fill_start,
    output drn_code_t                    fill_code,
    input  logic                         fill_busy,
    output logic                         arm,
    output logic            [       3:0] arm_noncoh,
    output logic                         discard,
    input  logic                         lanes_running,
    input  logic                         lanes_busy,
    output logic                         desc_valid,
    input  logic                         desc_ready,
    output pass_desc_t                   desc,
    output logic                         reader_flush,
    input  logic                         reader_idle,
    output logic                         rd_valid,
    output logic            [LANE_W-1:0] rd_addr,
    output logic            [ BIN_W-1:0] rd_bin,
    input  logic            [CELL_W-1:0] rd_value,
    input  logic                         ncoh_busy,
    output logic                         detect_clear,
    input  logic                         det_valid,
    input  det_result_t                  det
);

  localparam int unsigned FULL_PASSES = (HALF_CHIP_PHASES + LANES - PASS_OVERLAP - 1) /
      (LANES - PASS_OVERLAP);
  localparam logic [PHASE_W-1:0] PASS_STEP = PHASE_W'(LANES - PASS_OVERLAP);
  localparam logic [PHASE_W-1:0] PHASES = PHASE_W'(HALF_CHIP_PHASES);
  localparam logic [31:0] ALIAS_WORD = 32'(32 * BIN_WORD);
  localparam logic [19:0] DRIFT_FACTOR = 20'd853_079;
  localparam logic [15:0] THIRD_FACTOR = 16'd43_691;
  localparam int unsigned MOD_STEPS = 18;
  localparam int unsigned RED_W = 36;
  localparam logic [RED_W-1:0] MOD_OFFSET = RED_W'(64'(PHASE_COUNTS) << (MOD_STEPS - 1));
  localparam int unsigned MUL_W = 34;
  localparam int unsigned DRAIN_CYCLES = 15;

  typedef enum logic [5:0] {
    S_IDLE,
    S_FILL_START,
    S_FILL,
    S_CAP_REQ,
    S_CAP_WAIT,
    S_CAP_ABORT,
    S_PROP_DT,
    S_PROP_DT_HIGH,
    S_PROP_RATE,
    S_PROP_DRIFT,
    S_PROP_ROUND,
    S_PROP_SUM,
    S_PROP_DRIFT_SUB,
    S_PROP_WRAP,
    S_PROP_MOD,
    S_PROP_THIRD,
    S_PROP_START,
    S_PASS_ARM,
    S_PASS_PRIME,
    S_REPLAY_REQ,
    S_PASS_RUN,
    S_WAIT_RESULTS,
    S_DECIDE,
    S_FREQ,
    S_DWELL_SETUP,
    S_REFINE_LEFT,
    S_REFINE_RIGHT,
    S_REFINE_WAIT,
    S_REFINE_TEST,
    S_REFINE_FREQ,
    S_DWELL_DONE,
    S_CHOOSE,
    S_AGE_LOW,
    S_AGE_HIGH,
    S_FINISH,
    S_HANDOVER,
    S_DONE,
    S_DRAIN
  } state_e;

  typedef struct packed {
    logic valid;
    logic [PAIR_W:0] addr;
    logic [PHASE_W-1:0] phase;
    logic [BIN_W-1:0] bin;
    logic [CELL_W-1:0] peak;
    logic [CELL_W-1:0] second;
    logic [CELL_W-1:0] floor;
  } candidate_t;

  typedef struct packed {
    logic pass;
    logic [31:0] freq;
    logic [31:0] doppler;
    logic [COUNT_W-1:0] capture_count;
    candidate_t hit;
  } dwell_t;

  state_e state;
  // verilator lint_off UNUSEDSIGNAL
  // a search uses only some fields of its request and of the chosen dwell
  acq_job_t job_q;
  logic dwell_mode;
  logic dwell_index;
  logic dwell_count;
  dwell_t dwell[2];
  dwell_t chosen;
  // verilator lint_on UNUSEDSIGNAL
  candidate_t best;
  logic [31:0] best_freq;
  logic [COUNT_W-1:0] search_count;
  logic [COUNT_W-1:0] capture_count;
  logic [PHASE_W-1:0] tau0;
  logic [PASS_W-1:0] passes_total;
  logic [PASS_W-1:0] passes_issued;
  logic [PASS_W-1:0] results_seen;
  logic [3:0] noncoh;
  logic fresh;
  logic [31:0] nco;
  logic abort_pending;
  logic [31:0] cycles;
  logic [3:0] drain_count;
  acq_outcome_e outcome;
  logic [31:0] age;
  logic chosen_alias;
  logic [31:0] count_high;
  logic reused;
  logic handed_over_q;
  logic [31:0] dwell_freq;

  // shared sequencer multiplier
  logic signed [MUL_W-1:0] mul_a;
  logic signed [MUL_W-1:0] mul_b;
  logic [2*MUL_W-1:0] mul_p;
  logic signed [2*MUL_W-1:0] product;
  logic [1:0] mul_wait;

  // propagation
  logic [31:0] dt_low;
  logic dt_borrow;
  logic dt_too_old;
  logic signed [31:0] rate;
  logic signed [31:0] drift_half;
  logic signed [RED_W-1:0] reduce;
  logic [4:0] mod_step;
  logic [PHASE_W-1:0] prop_phase;
  logic [31:0] prop_freq;
  logic [COUNT_W-1:0] prop_from;

  // refinement
  logic [CELL_W-1:0] left_value;
  logic [CELL_W-1:0] right_value;
  logic [1:0] refine_wait;
  logic signed [1:0] quarter;

  // pass evaluation
  logic eval_busy;
  logic eval_done;
  logic eval_pass;
  pass_kind_e eval_kind;
  logic eval_has_peak;
  logic [CELL_W-1:0] eval_peak;
  logic [PAIR_W:0] eval_addr;
  logic [BIN_W-1:0] eval_bin;
  logic [PHASE_W-1:0] eval_phase;
  logic [CELL_W-1:0] eval_second;
  logic [CELL_W-1:0] eval_floor;

  assign product = signed'(mul_p);

  drn_mult #(
      .A_W(MUL_W),
      .B_W(MUL_W)
  ) u_mult (
      .clk(clk),
      .a  (mul_a),
      .b  (mul_b),
      .p  (mul_p)
  );

  drn_acq_eval u_eval (
      .clk         (clk),
      .rst_n       (rst_n),
      .go          (det_valid && state != S_DRAIN && !abort_pending),
      .det         (det),
      .search_alpha(job_q.req.alpha),
      .search_beta (job_q.req.beta),
      .dwell_alpha (dwell_count ? cfg.edge_alpha : cfg.verify_alpha),
      .busy        (eval_busy),
      .done        (eval_done),
      .pass        (eval_pass),
      .kind        (eval_kind),
      .has_peak    (eval_has_peak),
      .peak        (eval_peak),
      .addr        (eval_addr),
      .bin         (eval_bin),
      .phase       (eval_phase),
      .second      (eval_second),
      .floor       (eval_floor)
  );

  // main sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      job_q <= '0;
      dwell_mode <= 1'b0;
      dwell_index <= 1'b0;
      dwell_count <= 1'b0;
      dwell[0] <= '0;
      dwell[1] <= '0;
      chosen <= '0;
      chosen_alias <= 1'b0;
      count_high <= '0;
      reused <= 1'b0;
      best <= '0;
      best_freq <= '0;
      search_count <= '0;
      capture_count <= '0;
      tau0 <= '0;
      passes_total <= '0;
      passes_issued <= '0;
      results_seen <= '0;
      noncoh <= '0;
      fresh <= 1'b0;
      nco <= '0;
      abort_pending <= 1'b0;
      drain_count <= '0;
      outcome <= OUTCOME_NONE;
      age <= '0;
      mul_a <= '0;
      mul_b <= '0;
      mul_wait <= '0;
      dt_low <= '0;
      dt_borrow <= 1'b0;
      dt_too_old <= 1'b0;
      rate <= '0;
      drift_half <= '0;
      reduce <= '0;
      mod_step <= '0;
      prop_phase <= '0;
      prop_freq <= '0;
      prop_from <= '0;
      left_value <= '0;
      right_value <= '0;
      refine_wait <= '0;
      quarter <= '0;
    end else begin
      if (abort && state != S_IDLE && state != S_HANDOVER && state != S_DONE) begin
        abort_pending <= 1'b1;
      end

      // pass results
      if (eval_done) begin
        results_seen <= results_seen + 1'b1;
        if (eval_kind == PASS_SEARCH) begin
          if (eval_pass && (!best.valid || eval_peak > best.peak)) begin
            best <= '{
                valid: 1'b1,
                addr: eval_addr,
                phase: eval_phase,
                bin: eval_bin,
                peak: eval_peak,
                second: eval_second,
                floor: eval_floor
            };
          end
        end else begin
          dwell[dwell_index].pass <= eval_pass;
          dwell[dwell_index].hit <= '{
              valid: eval_has_peak,
              addr: eval_addr,
              phase: eval_phase,
              bin: eval_bin,
              peak: eval_peak,
              second: eval_second,
              floor: eval_floor
          };
        end
      end

      if (mul_wait != '0) begin
        mul_wait <= mul_wait - 1'b1;
      end

      case (state)
        S_IDLE: begin
          abort_pending <= 1'b0;
          if (job_valid) begin
            job_q <= job;
            state <= S_FILL_START;
            dwell_mode <= 1'b0;
            dwell_index <= 1'b0;
            dwell_count <= 1'b0;
            dwell[0] <= '0;
            dwell[1] <= '0;
            best <= '0;
            chosen <= '0;
            chosen_alias <= 1'b0;
            age <= '0;
            passes_issued <= '0;
            results_seen <= '0;
            noncoh <= job.req.noncoh;
            fresh <= job.req.fresh || job.req.research;
            nco <= job.req.nco_offset + HALF_BIN_WORD;
            passes_total <= job.req.full ? PASS_W'(FULL_PASSES) : job.req.num_passes;
            tau0 <= job.req.full ? '0 : job.req.start_phase;
          end
        end

        S_FILL_START: state <= S_FILL;

        S_FILL: begin
          if (!fill_busy) begin
            state <= abort_pending ? S_DRAIN : S_CAP_REQ;
          end
        end

        S_CAP_REQ: begin
          if (cap_req_ready) begin
            state <= abort_pending ? S_CAP_ABORT : S_CAP_WAIT;
          end
        end

        S_CAP_WAIT: begin
          if (cap_done) begin
            if (abort_pending) begin
              state <= S_DRAIN;
            end else begin
              capture_count <= cap_rsp.start_count;
              if (!dwell_mode) begin
                search_count <= cap_rsp.start_count;
                reused <= cap_rsp.reused;
              end
              if (dwell_mode || job_q.req.research) begin
                state <= S_PROP_DT;
              end else begin
                state <= S_PASS_ARM;
              end
            end
          end else if (abort_pending) begin
            state <= S_CAP_ABORT;
          end
        end

        S_CAP_ABORT: state <= S_DRAIN;

        // phase propagation to the new capture
        S_PROP_DT: begin
          {dt_borrow, dt_low} <= {1'b0, capture_count[31:0]} - {1'b0, prop_from[31:0]};
          mul_a <= MUL_W'(signed'(clamp24(prop_freq)));
          mul_b <= MUL_W'(DRIFT_FACTOR);
          mul_wait <= 2'd3;
          state <= abort_pending ? S_DRAIN : S_PROP_DT_HIGH;
        end

        S_PROP_DT_HIGH: begin
          dt_too_old <= capture_count[63:32] != prop_from[63:32] + 32'(dt_borrow);
          state <= S_PROP_RATE;
        end

        S_PROP_RATE: begin
          if (mul_wait == '0) begin
            rate  <= 32'(product >>> 20);
            state <= S_PROP_DRIFT;
          end
        end

        S_PROP_DRIFT: begin
          mul_a <= MUL_W'({1'b0, dt_low});
          mul_b <= MUL_W'(rate);
          mul_wait <= 2'd3;
          state <= S_PROP_ROUND;
        end

        S_PROP_ROUND: begin
          if (mul_wait == '0) begin
            drift_half <= 32'(product >>> 35);
            reduce <= RED_W'(prop_phase) + RED_W'({prop_phase, 1'b0});
            state <= S_PROP_SUM;
          end
        end

        // e = 3 tau - dt - drift, lifted by 61380 x 2^17 so that it is positive
        S_PROP_SUM: begin
          drift_half <= (drift_half + 32'sd1) >>> 1;
          reduce <= reduce - RED_W'(dt_low);
          state <= S_PROP_DRIFT_SUB;
        end

        S_PROP_DRIFT_SUB: begin
          reduce <= reduce - RED_W'(drift_half);
          state  <= S_PROP_WRAP;
        end

        S_PROP_WRAP: begin
          reduce <= reduce + MOD_OFFSET;
          mod_step <= 5'(MOD_STEPS - 1);
          state <= S_PROP_MOD;
        end

        S_PROP_MOD: begin
          if (reduce >= (RED_W'(PHASE_COUNTS) << mod_step)) begin
            reduce <= reduce - (RED_W'(PHASE_COUNTS) << mod_step);
          end
          if (mod_step == '0) begin
            state <= S_PROP_THIRD;
          end else begin
            mod_step <= mod_step - 1'b1;
          end
        end

        S_PROP_THIRD: begin
          mul_a <= MUL_W'(reduce + 1'b1);
          mul_b <= MUL_W'(THIRD_FACTOR);
          mul_wait <= 2'd3;
          state <= S_PROP_START;
        end

        S_PROP_START: begin
          if (mul_wait == '0) begin
            if (dt_too_old) begin
              state <= abort_pending ? S_DRAIN : S_DWELL_DONE;
            end else begin
              tau0  <= start_of(PHASE_W'(product >>> 17));
              state <= abort_pending ? S_DRAIN : S_PASS_ARM;
            end
          end
        end

        // passes
        S_PASS_ARM: begin
          if (abort_pending) begin
            state <= S_DRAIN;
          end else if (!lanes_running && desc_ready) begin
            state <= S_PASS_PRIME;
          end
        end

        S_PASS_PRIME: begin
          if (lanes_running) begin
            state <= S_REPLAY_REQ;
          end
        end

        S_REPLAY_REQ: begin
          if (replay_req_ready) begin
            passes_issued <= passes_issued + 1'b1;
            state <= S_PASS_RUN;
          end
        end

        S_PASS_RUN: begin
          if (abort_pending) begin
            state <= S_DRAIN;
          end else if (!lanes_running) begin
            if (passes_issued == passes_total) begin
              state <= S_WAIT_RESULTS;
            end else begin
              tau0  <= (tau0 + PASS_STEP >= PHASES) ? tau0 + PASS_STEP - PHASES : tau0 + PASS_STEP;
              state <= S_PASS_ARM;
            end
          end
        end

        S_WAIT_RESULTS: begin
          if (abort_pending) begin
            state <= S_DRAIN;
          end else if (results_seen == passes_issued && !eval_busy) begin
            state <= dwell_mode ? S_DWELL_DONE : S_DECIDE;
          end
        end

        // candidate frequency F_k = F0 + half bin + k x bin
        S_DECIDE: begin
          if (!best.valid) begin
            outcome <= OUTCOME_NOT_FOUND;
            state   <= S_DONE;
          end else begin
            mul_a <= MUL_W'(signed'(best.bin));
            mul_b <= MUL_W'(BIN_WORD);
            mul_wait <= 2'd3;
            state <= S_FREQ;
          end
        end

        S_FREQ: begin
          if (mul_wait == '0) begin
            best_freq <= nco + 32'(product);
            if (job_q.req.verify && !job_q.req.research) begin
              dwell_mode <= 1'b1;
              dwell_index <= 1'b0;
              dwell_count <= best.bin == 5'd16 || best.bin == 5'd15;
              state <= S_DWELL_SETUP;
            end else begin
              chosen <= '{
                  pass: 1'b1,
                  freq: nco + 32'(product),
                  doppler: nco + 32'(product),
                  capture_count: search_count,
                  hit: best
              };
              outcome <= OUTCOME_FOUND;
              state <= S_AGE_LOW;
            end
          end
        end

        // verification dwell on a fresh capture
        S_DWELL_SETUP: begin
          dwell[dwell_index].freq <= dwell_freq;
          nco <= dwell_freq;
          prop_freq <= dwell_freq;
          prop_phase <= best.phase;
          prop_from <= search_count;
          noncoh <= dwell_count ? cfg.edge_noncoh : job_q.req.noncoh;
          fresh <= 1'b1;
          passes_total <= passes_issued + PASS_W'(1);
          state <= abort_pending ? S_DRAIN : S_CAP_REQ;
        end

        S_REFINE_LEFT: state <= S_REFINE_RIGHT;

        S_REFINE_RIGHT: begin
          refine_wait <= 2'd2;
          state <= S_REFINE_WAIT;
        end

        S_REFINE_WAIT: begin
          refine_wait <= refine_wait - 1'b1;
          if (refine_wait == 2'd2) begin
            left_value <= rd_value;
          end
          if (refine_wait == 2'd1) begin
            right_value <= rd_value;
            mul_a <= MUL_W'(dwell[dwell_index].hit.peak);
            mul_b <= MUL_W'(11);
            mul_wait <= 2'd3;
            state <= S_REFINE_TEST;
          end
        end

        S_REFINE_TEST: begin
          if (mul_wait == '0) begin
            if (right_value > left_value && MUL_W'({right_value, 5'd0}) > MUL_W'(product)) begin
              quarter <= 2'sd1;
            end else if (left_value > right_value &&
                         MUL_W'({left_value, 5'd0}) > MUL_W'(product)) begin
              quarter <= -2'sd1;
            end else begin
              quarter <= 2'sd0;
            end
            mul_a <= MUL_W'(signed'(dwell[dwell_index].hit.bin));
            mul_b <= MUL_W'(BIN_WORD);
            mul_wait <= 2'd3;
            state <= S_REFINE_FREQ;
          end
        end

        S_REFINE_FREQ: begin
          if (mul_wait == '0) begin
            dwell[dwell_index].doppler <= dwell[dwell_index].freq + 32'(product) +
                ((quarter == 2'sd1) ? QUARTER_BIN_WORD : '0) -
                ((quarter == -2'sd1) ? QUARTER_BIN_WORD : '0);
            dwell[dwell_index].capture_count <= capture_count;
            state <= S_CHOOSE;
          end
        end

        S_DWELL_DONE: begin
          if (abort_pending) begin
            state <= S_DRAIN;
          end else if (dwell[dwell_index].pass && !dt_too_old) begin
            state <= S_REFINE_LEFT;
          end else begin
            dwell[dwell_index].pass <= 1'b0;
            state <= S_CHOOSE;
          end
        end

        S_CHOOSE: begin
          if (dwell_count && !dwell_index) begin
            dwell_index <= 1'b1;
            state <= S_DWELL_SETUP;
          end else if (dwell[0].pass &&
                       (!dwell[1].pass || dwell[0].hit.peak >= dwell[1].hit.peak)) begin
            chosen <= dwell[0];
            chosen_alias <= 1'b0;
            outcome <= OUTCOME_VERIFIED;
            state <= S_AGE_LOW;
          end else if (dwell[1].pass) begin
            chosen <= dwell[1];
            chosen_alias <= 1'b1;
            outcome <= OUTCOME_VERIFIED;
            state <= S_AGE_LOW;
          end else begin
            outcome <= OUTCOME_REJECTED;
            state   <= S_DONE;
          end
        end

        // age of the capture behind the result
        S_AGE_LOW: begin
          {dt_borrow, dt_low} <= {1'b0, tick.count[31:0]} - {1'b0, chosen.capture_count[31:0]};
          count_high <= tick.count[63:32];
          state <= S_AGE_HIGH;
        end

        S_AGE_HIGH: begin
          age   <= (count_high != chosen.capture_count[63:32] + 32'(dt_borrow)) ? '1 : dt_low;
          state <= S_FINISH;
        end

        S_FINISH: begin
          if (!job_q.req.handover && !job_q.req.research) begin
            state <= S_DONE;
          end else if (outcome == OUTCOME_FOUND && age > cfg.max_age) begin
            outcome <= OUTCOME_STALE;
            state   <= S_DONE;
          end else begin
            state <= S_HANDOVER;
          end
        end

        S_HANDOVER: begin
          if (handover_ready) begin
            state <= S_DONE;
          end
        end

        S_DONE: state <= S_IDLE;

        S_DRAIN: begin
          outcome <= OUTCOME_ABORTED;
          if (fill_busy || lanes_busy || !reader_idle || ncoh_busy) begin
            drain_count <= 4'(DRAIN_CYCLES);
          end else if (drain_count != '0) begin
            drain_count <= drain_count - 1'b1;
          end else begin
            state <= S_DONE;
          end
        end

        default: state <= S_IDLE;
      endcase

      // a re-search is propagated from its own phase and frequency
      if (state == S_IDLE && job_valid) begin
        prop_freq  <= job.req.nco_offset;
        prop_phase <= job.req.start_phase;
        prop_from  <= job.phase_count;
      end
    end
  end

  function automatic logic signed [23:0] clamp24(logic [31:0] value);
    if ($signed(value) > 32'sd8_388_607) begin
      return 24'sd8_388_607;
    end else if ($signed(value) < -32'sd8_388_608) begin
      return -24'sd8_388_608;
    end
    return 24'(value);
  endfunction

  // pass start tau' - L/2 modulo 20460, with tau' = 20460 taken as 0
  function automatic logic [PHASE_W-1:0] start_of(logic [PHASE_W-1:0] phase);
    logic [PHASE_W-1:0] wrapped;
    wrapped = (phase >= PHASES) ? phase - PHASES : phase;
    return (wrapped >= PHASE_W'(LANES / 2)) ? wrapped - PHASE_W'(LANES / 2) :
        wrapped + PHASES - PHASE_W'(LANES / 2);
  endfunction

  // the second dwell of an edge bin looks at the other alias, 20 kHz away
  always_comb begin
    if (!dwell_index) begin
      dwell_freq = best_freq;
    end else if (best.bin == 5'd16) begin
      dwell_freq = best_freq + ALIAS_WORD;
    end else begin
      dwell_freq = best_freq - ALIAS_WORD;
    end
  end

  assign job_pop = state == S_IDLE && job_valid;
  assign busy = state != S_IDLE;
  assign search_start = state == S_FILL_START;
  assign fill_start = state == S_FILL_START;
  assign fill_code = job_q.req.code;
  assign detect_clear = state == S_FILL_START || state == S_DRAIN;
  assign reader_flush = state == S_DRAIN;
  assign discard = state == S_DRAIN;

  assign arm = state == S_PASS_ARM && !abort_pending && !lanes_running && desc_ready;
  assign arm_noncoh = noncoh;
  assign desc_valid = arm;
  assign desc = '{kind: dwell_mode ? PASS_VERIFY : PASS_SEARCH, tau0: tau0, noncoh: noncoh};

  // handshakes
  assign cap_req_valid = state == S_CAP_REQ;
  assign cap_req = '{
          input_sel: job_q.req.input_sel,
          prn: job_q.req.prn,
          noncoh: noncoh,
          nco_offset: nco,
          fresh: fresh
      };
  assign cap_abort = state == S_CAP_ABORT;

  assign replay_req_valid = state == S_REPLAY_REQ;
  assign replay_req = '{start: SNAP_ADDR_W'(tau0), length: SNAP_ADDR_W'(replay_length(noncoh))};

  function automatic logic [SNAP_ADDR_W-1:0] replay_length(logic [3:0] windows);
    logic [SNAP_ADDR_W-1:0] length;
    length = SNAP_ADDR_W'(LANES - 1);
    for (int unsigned w = 1; w <= MAX_NONCOH; w++) begin
      if (4'(w) <= windows) begin
        length = length + SNAP_ADDR_W'(SNAP_SAMPLES_PER_MS);
      end
    end
    return length;
  endfunction

  // read-back of the neighbours of the box peak
  assign rd_valid = state == S_REFINE_LEFT || state == S_REFINE_RIGHT;
  assign rd_addr = LANE_W'(dwell[dwell_index].hit.addr);
  assign rd_bin = (state == S_REFINE_LEFT) ? dwell[dwell_index].hit.bin - 1'b1 :
      dwell[dwell_index].hit.bin + 1'b1;

  assign handover_valid = state == S_HANDOVER;
  assign handover = '{
          channel: job_q.req.channel,
          gen: job_q.req.gen,
          input_sel: job_q.req.input_sel,
          prn: job_q.req.prn,
          code: job_q.req.code,
          code_phase: chosen.hit.phase,
          doppler: chosen.doppler,
          capture_count: chosen.capture_count,
          age: age,
          peak: 32'(chosen.hit.peak),
          second: 32'(chosen.hit.second),
          floor: 32'(chosen.hit.floor)
      };
  assign evt_handover = state == S_HANDOVER && handover_ready;
  assign evt_done = state == S_DONE;

  // search cycles, capture waits and the handover wait excluded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles <= '0;
    end else if (state == S_IDLE) begin
      cycles <= job_valid ? 32'd1 : '0;
    end else if (state != S_CAP_REQ && state != S_CAP_WAIT && state != S_HANDOVER &&
                 cycles != '1) begin
      cycles <= cycles + 1'b1;
    end
  end

  assign result_write = state == S_DONE;
  assign result = '{
          outcome: outcome,
          edge_alias: outcome == OUTCOME_VERIFIED && chosen_alias,
          reused: reused,
          handed_over: handed_over_q,
          research: job_q.req.research,
          prn: job_q.req.prn,
          channel: job_q.req.channel,
          phase: chosen.hit.phase,
          doppler: chosen.doppler,
          peak: chosen.hit.peak,
          second: chosen.hit.second,
          floor: chosen.hit.floor,
          capture_count: chosen.capture_count,
          age: age,
          cycles: cycles
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_over_q <= 1'b0;
    end else if (state == S_IDLE) begin
      handed_over_q <= 1'b0;
    end else if (evt_handover) begin
      handed_over_q <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_cap_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_req_valid && !cap_req_ready |=> cap_req_valid && $stable(
      cap_req
  ))
  else $error("drn_acq_ctrl: capture request withdrawn");
  a_replay_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_req_valid && !replay_req_ready |=> replay_req_valid && $stable(
      replay_req
  ))
  else $error("drn_acq_ctrl: replay request withdrawn");
  a_handover_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      handover_valid && !handover_ready |=> handover_valid && $stable(
      handover
  ))
  else $error("drn_acq_ctrl: handover withdrawn");
  a_desc_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> desc_ready)
  else $error("drn_acq_ctrl: pass descriptor refused");
  a_cap_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cap_done |-> state == S_CAP_WAIT)
  else $error("drn_acq_ctrl: capture done without a capture");
  a_results_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) results_seen <= passes_issued)
  else $error("drn_acq_ctrl: more pass results than passes");
  a_tau0_range :
  assert property (@(posedge clk) disable iff (!rst_n) tau0 < PHASES)
  else $error("drn_acq_ctrl: pass start out of range");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
