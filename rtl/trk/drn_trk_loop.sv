module drn_trk_loop
  import drn_pkg::*;
  import drn_trk_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // handover, attempt and code settings are used elsewhere
    input  trk_cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // dump update
    input  logic                    update_start,
    input  drn_dump_t               dump,
    input  trk_state_t              state_in,
    input  logic                    code_lock_in,
    input  logic                    phase_lock_in,
    input  logic        [CN0_W-1:0] cn0_in,
    input  logic                    fold,
    input  logic        [     31:0] fold_carrier,
    output trk_state_t              state_out,
    output logic        [     31:0] carrier_word,
    output logic        [     31:0] code_word,
    output logic        [CN0_W-1:0] cn0,
    output logic                    code_lock,
    output logic                    phase_lock,
    output logic signed [ACC_W-1:0] soft_prompt,
    output logic                    loss,
    output logic                    done
);

  localparam int unsigned LOCK_SCALE_MSB = 22;
  localparam logic [7:0] LOG_CORR[16] = '{
      8'd3,
      8'd9,
      8'd14,
      8'd17,
      8'd20,
      8'd21,
      8'd22,
      8'd22,
      8'd21,
      8'd20,
      8'd18,
      8'd16,
      8'd13,
      8'd10,
      8'd6,
      8'd2
  };

  typedef logic signed [WIDE_W-1:0] wide_t;

  trk_step_e step;
  logic [2:0] issue_index;
  logic [1:0] wait_count;

  // the whole dump is latched, the fields used by the sequencer are ignored here
  /* verilator lint_off UNUSEDSIGNAL */
  drn_dump_t dump_q;
  /* verilator lint_on UNUSEDSIGNAL */
  trk_state_t st;
  trk_gain_set_t gains;
  logic code_lock_q;
  logic phase_lock_q;
  logic [CN0_W-1:0] cn0_q;

  // normalized costas error and fll engagement
  logic signed [POWER_W:0] signal_power;
  logic norm_use;
  logic pulling;
  logic fll_on;
  logic fll_gate_next;
  logic root_start;
  logic root_done;
  logic root_ready;
  logic [ROOT_W-1:0] root;

  // discriminators
  logic [6:0] cordic_have;
  logic signed [ANGLE_W-1:0] angle_first;
  logic signed [ANGLE_W-1:0] angle_second;
  logic signed [ANGLE_W-1:0] freq_error;
  logic [MAG_W-1:0] mag_early;
  logic [MAG_W-1:0] mag_late;
  logic ratio_zero;
  logic signed [ACC_W:0] i_second;
  logic signed [ACC_W:0] q_second;

  // gain and power products
  wide_t term[NUM_MULT_TAGS];

  // powers and filters
  wide_t power_p;
  wide_t power_d;
  wide_t power_n;
  wide_t avg_p;
  wide_t avg_n;
  wide_t lp_d;
  wide_t lp_p;
  wide_t excess;
  logic signed [FLL_AVG_W+1:0] fl_avg;
  logic [5:0] exp_excess;
  logic [5:0] exp_noise;
  logic [5:0] exp_lock;
  logic [7:0] mant_excess;
  logic [7:0] mant_noise;
  logic [LOG_W-1:0] log_excess;
  logic [LOG_W-1:0] log_noise;
  logic cn0_valid;
  logic signed [LOG_W:0] log_ratio;
  logic [5:0] lock_shift;
  logic signed [OPERAND_W-1:0] lock_diff_scaled;
  logic signed [OPERAND_W-1:0] lock_power_scaled;

  // lock decisions
  logic [PL_COUNT_W-1:0] pl_count_next;
  logic [FL_COUNT_W-1:0] fl_count_next;
  logic [CL_COUNT_W-1:0] cl_count_next;
  logic [CL_COUNT_W-1:0] cl_limit;
  logic phase_lock_next;
  logic false_lock;
  logic run_failed;
  logic cn0_high;
  wide_t cn0_sum;
  logic pl_ok;
  logic pl_hold;
  logic [PULL_COUNT_W-1:0] pull_count_next;
  logic [PULL_COUNT_W-1:0] pull_floor;
  logic [PULL_COUNT_W-1:0] pull_bound;
  logic held_next;
  logic settled_lock;

  // soft prompt scale
  logic [5:0] soft_step;
  logic signed [ROOT_W:0] soft_delta;
  logic [5:0] soft_exp;
  logic soft_zero;
  logic [SOFT_FACTOR_W-1:0] soft_factor;
  logic [OPERAND_W+SOFT_FACTOR_W-1:0] soft_product;
  wide_t soft_round;

  // loop filter
  wide_t rate_acc;
  wide_t freq_acc;
  wide_t freq_step;
  logic signed [DOPPLER_W-1:0] doppler;
  wide_t code_acc;

  function automatic wide_t round_shift(logic signed [PRODUCT_W-1:0] value,
                                        logic [SHIFT_W-1:0] shift);
    wide_t x;
    x = WIDE_W'(value);
    if (shift != '0) begin
      x = x + (wide_t'(1) <<< (shift - 1'b1));
    end
    return x >>> shift;
  endfunction

  function automatic wide_t saturate(wide_t value, int unsigned width);
    wide_t top;
    wide_t bottom;
    wide_t result;
    top = (wide_t'(1) <<< (width - 1)) - 1;
    bottom = -(wide_t'(1) <<< (width - 1));
    if (value > top) begin
      result = top;
    end else if (value < bottom) begin
      result = bottom;
    end else begin
      result = value;
    end
    return result;
  endfunction

  // halving search, so the depth grows with the log of the width
  function automatic logic [5:0] leading_one(logic [POWER_W-1:0] value);
    logic [63:0] bits64;
    logic [31:0] bits32;
    logic [15:0] bits16;
    logic [ 7:0] bits8;
    // one bit of the last pair never decides the index
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ 3:0] bits4;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ 5:0] index;
    bits64 = 64'(value);
    index[5] = |bits64[63:32];
    bits32 = index[5] ? bits64[63:32] : bits64[31:0];
    index[4] = |bits32[31:16];
    bits16 = index[4] ? bits32[31:16] : bits32[15:0];
    index[3] = |bits16[15:8];
    bits8 = index[3] ? bits16[15:8] : bits16[7:0];
    index[2] = |bits8[7:4];
    bits4 = index[2] ? bits8[7:4] : bits8[3:0];
    index[1] = |bits4[3:2];
    index[0] = index[1] ? bits4[3] : bits4[1];
    return index;
  endfunction

  function automatic logic [7:0] mantissa(logic [POWER_W-1:0] bits, logic [5:0] exponent);
    logic [7:0] result;
    if (exponent >= 6'd8) begin
      result = 8'(bits >> (exponent - 6'd8));
    end else begin
      result = 8'(bits << (6'd8 - exponent));
    end
    return result;
  endfunction

  // running mean of the amplitude until the update count reaches 2^SOFT_K
  function automatic logic [5:0] soft_shift(logic [UPDATE_COUNT_W-1:0] updates);
    logic [5:0] index;
    index = leading_one(POWER_W'(updates) + 1'b1);
    return (index > 6'(SOFT_K)) ? 6'(SOFT_K) : index;
  endfunction

  function automatic logic [SOFT_MANT_W-1:0] soft_mantissa(logic [ROOT_W-1:0] bits,
                                                           logic [5:0] exponent);
    logic [SOFT_MANT_W-1:0] fraction;
    if (exponent >= 6'(SOFT_MANT_W)) begin
      fraction = SOFT_MANT_W'(bits >> (exponent - 6'(SOFT_MANT_W)));
    end else begin
      fraction = SOFT_MANT_W'(bits << (6'(SOFT_MANT_W) - exponent));
    end
    return fraction;
  endfunction

  function automatic logic [LOG_W-1:0] log_value(logic [7:0] fraction, logic [5:0] exponent);
    return {exponent, 8'd0} + LOG_W'(fraction) + LOG_W'(LOG_CORR[fraction[7:4]]);
  endfunction

  function automatic logic [31:0] if_word(logic [INPUT_W-1:0] input_sel);
    return (int'(input_sel) < MAX_INPUTS) ? cfg.if_word[input_sel] : '0;
  endfunction


  assign gains = cfg.gains[phase_lock_q];

  drn_trk_ops u_ops (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .gains            (gains),
      .step             (step),
      .issue_index      (issue_index),
      .update_start     (update_start),
      .dump_q           (dump_q),
      .i_second         (i_second),
      .q_second         (q_second),
      .freq_error       (freq_error),
      .ratio_zero       (ratio_zero),
      .lock_power_scaled(lock_power_scaled),
      .log_ratio        (log_ratio),
      .doppler          (doppler),
      .dll_gain         (cfg.dll[phase_lock_q]),
      .fll_on           (fll_on),
      .pulling          (pulling),
      .norm_use         (norm_use),
      .root             (root),
      .term             (term),
      .cordic_have      (cordic_have),
      .angle_first      (angle_first),
      .angle_second     (angle_second),
      .mag_early        (mag_early),
      .mag_late         (mag_late)
  );

  assign root_start = step == S_ISSUE && issue_index == '0;

  drn_trk_sqrt u_sqrt (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (root_start),
      .radicand(signal_power > 0 ? POWER_W'(signal_power) : '0),
      .root    (root),
      .done    (root_done)
  );

  drn_mult #(
      .A_W   (OPERAND_W),
      .B_W   (SOFT_FACTOR_W),
      .SIGNED(1'b1)
  ) u_soft_mult (
      .clk(clk),
      .a  (dump_q.ip),
      .b  (soft_factor),
      .p  (soft_product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_ready <= 1'b0;
    end else if (update_start) begin
      root_ready <= 1'b0;
    end else if (root_done) begin
      root_ready <= 1'b1;
    end
  end

  // pull-in bound, never below the earliest declaration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pull_floor <= '1;
      pull_bound <= '1;
    end else begin
      pull_floor <= PULL_COUNT_W'(settle_limit(cfg.pl_k)) + PULL_COUNT_W'(cfg.pl_confirm);
      pull_bound <= (cfg.pull_limit > pull_floor) ? cfg.pull_limit : pull_floor;
    end
  end

  // sequence control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= S_IDLE;
      issue_index <= '0;
      wait_count <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (step)
        S_IDLE: begin
          if (update_start) begin
            step <= S_FOLD;
          end
        end
        S_FOLD: begin
          step <= S_ISSUE;
          issue_index <= '0;
        end
        S_ISSUE: begin
          issue_index <= issue_index + 1'b1;
          if (issue_index == 3'd4) begin
            step <= S_WAIT_CORDIC;
          end
        end
        S_WAIT_CORDIC: begin
          if (cordic_have[C_LATE:C_PROMPT] == '1) begin
            step <= S_WAIT_ROOT;
          end
        end
        S_WAIT_ROOT: begin
          if (root_ready) begin
            step <= S_NORM_ISSUE;
          end
        end
        S_NORM_ISSUE: step <= S_NORM_WAIT;
        S_NORM_WAIT: begin
          if (cordic_have[C_NORM]) begin
            step <= S_NORM_SCALE;
          end
        end
        S_NORM_SCALE: begin
          step <= S_NORM_PRODUCT;
          wait_count <= '0;
        end
        S_NORM_PRODUCT: begin
          wait_count <= wait_count + 1'b1;
          if (wait_count == 2'd1) begin
            step <= S_SUMS;
          end
        end
        S_SUMS: step <= S_GAIN_P;
        S_GAIN_P: step <= S_GAIN_W;
        S_GAIN_W: step <= S_FILTER;
        S_FILTER: step <= S_GAIN_A;
        S_GAIN_A: step <= S_FLL_W;
        S_FLL_W: step <= S_FLL_A;
        S_FLL_A: step <= S_LOG_EXP;
        S_LOG_EXP: step <= S_LOG_MANT;
        S_LOG_MANT: step <= S_LOG_SUM;
        S_LOG_SUM: step <= S_LOG_DIFF;
        S_LOG_DIFF: step <= S_CN0_MULT;
        S_CN0_MULT: step <= S_RATE_PLL;
        S_RATE_PLL: step <= S_RATE_FLL;
        S_RATE_FLL: step <= S_RATE_SAT;
        S_RATE_SAT: step <= S_FREQ_RATE;
        S_FREQ_RATE: step <= S_FREQ_PLL;
        S_FREQ_PLL: step <= S_FREQ_FLL;
        S_FREQ_FLL: step <= S_FREQ_SAT;
        S_FREQ_SAT: step <= S_LOCKS;
        S_LOCKS: step <= S_FREQ_STEP;
        S_FREQ_STEP: step <= S_STEP_SAT;
        S_STEP_SAT: step <= S_CARRIER;
        S_CARRIER: step <= S_CARRIER_SAT;
        S_CARRIER_SAT: step <= S_DOPPLER;
        S_DOPPLER: step <= S_DOPPLER_SAT;
        S_DOPPLER_SAT: step <= S_AID;
        S_AID: step <= S_DLL;
        S_DLL: begin
          if (cordic_have[C_RATIO]) begin
            step <= S_DLL_WAIT;
            wait_count <= '0;
          end
        end
        S_DLL_WAIT: begin
          wait_count <= wait_count + 1'b1;
          if (wait_count == 2'd2) begin
            step <= S_CODE_AID;
          end
        end
        S_CODE_AID: step <= S_CODE_DLL;
        S_CODE_DLL: begin
          step <= S_IDLE;
          done <= 1'b1;
        end
        default: step <= S_IDLE;
      endcase
    end
  end

  // dump update datapath
  always_ff @(posedge clk) begin
    case (step)
      S_IDLE: begin
        if (update_start) begin
          dump_q <= dump;
          st <= state_in;
          code_lock_q <= code_lock_in;
          phase_lock_q <= phase_lock_in;
          cn0_q <= cn0_in;
        end
      end

      // host update folding
      S_FOLD: begin
        i_second <= (ACC_W + 1)'(dump_q.ip) - (ACC_W + 1)'(dump_q.ip_half);
        q_second <= (ACC_W + 1)'(dump_q.qp) - (ACC_W + 1)'(dump_q.qp_half);
        signal_power <= $signed({1'b0, st.avg_p}) - $signed({1'b0, st.avg_n});
        // the fll pulls in until a confirmation run starts, the pll rate term waits for it
        pulling <= !phase_lock_q && st.pl_count == '0;
        fll_on <= phase_lock_q || (st.pl_count == '0 && fll_gate_next);
        st.fll_gate <= fll_gate_next;
        soft_step <= soft_shift(st.updates);
        if (fold) begin
          st.freq <= freq_from_word(fold_carrier - if_word(st.input_sel));
          st.rate <= '0;
        end
      end

      S_WAIT_ROOT: norm_use <= phase_lock_q && signal_power > 0 && cn0_q < cfg.weak_cn0;

      // soft amplitude average, then the scale from its leading one
      S_NORM_ISSUE: soft_delta <= $signed({1'b0, root}) - $signed({1'b0, st.soft_amp});
      S_NORM_SCALE: begin
        st.soft_amp <= ROOT_W'($signed({1'b0, st.soft_amp}) + (soft_delta >>> soft_step));
      end
      S_NORM_PRODUCT: begin
        if (wait_count == '0) begin
          soft_exp  <= leading_one(POWER_W'(st.soft_amp));
          soft_zero <= st.soft_amp == '0;
        end else begin
          soft_factor <= SOFT_NORM[soft_mantissa(st.soft_amp, soft_exp)];
        end
      end

      // powers and discriminators
      S_SUMS: begin
        power_p <= term[M_IP2] + term[M_QP2];
        power_d <= term[M_IP2] - term[M_QP2];
        power_n <= term[M_IN2] + term[M_QN2];
        freq_error <= angle_second - angle_first;
        ratio_zero <= mag_early == '0 && mag_late == '0;
      end

      // filter errors
      S_GAIN_P: begin
        avg_p  <= power_p - wide_t'(st.avg_p);
        avg_n  <= power_n - wide_t'(st.avg_n);
        lp_d   <= power_d - wide_t'(st.lp_d);
        lp_p   <= power_p - wide_t'(st.lp_p);
        fl_avg <= (FLL_AVG_W + 2)'(freq_error) - (FLL_AVG_W + 2)'(st.fl_avg);
      end

      // filter updates, shift and add in separate cycles
      S_GAIN_W: begin
        soft_round <= wide_t'($signed(
            soft_product
        )) + (wide_t'(1) <<< (soft_exp + 6'(SOFT_SHIFT_BIAS - 1)));
        if (st.primed) begin
          avg_p <= avg_p >>> cfg.cn0_k;
          avg_n <= avg_n >>> cfg.cn0_k;
          lp_d  <= lp_d >>> cfg.pl_k;
          lp_p  <= lp_p >>> cfg.pl_k;
        end else begin
          avg_p <= power_p;
          avg_n <= power_n;
          lp_d  <= power_d;
          lp_p  <= power_p;
        end
        fl_avg <= fl_avg >>> cfg.fl_k;
      end

      S_FILTER: begin
        soft_prompt <= soft_zero ? '0 : ACC_W'(saturate(
            soft_round >>> (soft_exp + 6'(SOFT_SHIFT_BIAS)), ACC_W
        ));
        if (st.primed) begin
          avg_p <= wide_t'(st.avg_p) + avg_p;
          avg_n <= wide_t'(st.avg_n) + avg_n;
          lp_d  <= wide_t'(st.lp_d) + lp_d;
          lp_p  <= wide_t'(st.lp_p) + lp_p;
        end
        fl_avg <= (FLL_AVG_W + 2)'(st.fl_avg) + fl_avg;
      end

      S_GAIN_A: begin
        excess <= avg_p - avg_n;
      end

      // log domain c/n0 and lock scaling
      S_LOG_EXP: begin
        exp_excess <= leading_one(POWER_W'(excess));
        exp_noise  <= leading_one(POWER_W'(avg_n));
        exp_lock   <= leading_one(POWER_W'(lp_p));
        cn0_valid  <= excess > 0 && avg_n != '0;
      end

      S_LOG_MANT: begin
        mant_excess <= mantissa(POWER_W'(excess), exp_excess);
        mant_noise  <= mantissa(POWER_W'(avg_n), exp_noise);
        lock_shift  <= (exp_lock > 6'(LOCK_SCALE_MSB)) ? exp_lock - 6'(LOCK_SCALE_MSB) : '0;
      end

      S_LOG_SUM: begin
        log_excess <= log_value(mant_excess, exp_excess);
        log_noise  <= log_value(mant_noise, exp_noise);
      end

      S_LOG_DIFF: begin
        log_ratio <= $signed({1'b0, log_excess}) - $signed({1'b0, log_noise});
        lock_diff_scaled <= OPERAND_W'(lp_d >>> lock_shift);
      end

      S_CN0_MULT: ;

      // loop filter
      S_RATE_PLL: rate_acc <= wide_t'(st.rate) + term[M_PLL_A];
      S_RATE_FLL: rate_acc <= rate_acc + term[M_FLL_A];
      S_RATE_SAT: rate_acc <= saturate(rate_acc, RATE_W);
      S_FREQ_PLL: freq_acc <= freq_acc + term[M_PLL_W];
      S_FREQ_FLL: freq_acc <= freq_acc + term[M_FLL_W];
      S_FREQ_SAT: freq_acc <= saturate(freq_acc, FREQ_W);

      // threshold products are ready here
      S_FREQ_RATE: begin
        freq_acc <= wide_t'(st.freq) + rate_acc;
        pl_ok <= settled_lock && lp_p != '0 && (wide_t'(lock_diff_scaled) <<< 16) > term[M_PL];
        pl_hold <= settled_lock && lp_p != '0 && (wide_t'(lock_diff_scaled) <<< 16) > term[M_HOLD];
        cn0_sum <= term[M_CN0] + wide_t'(CN0_OFFSET);
      end

      // lock detectors
      S_LOCKS: begin
        phase_lock <= phase_lock_next;
        st.pl_count <= pl_count_next;
        st.fl_count <= fl_count_next;
        st.pull_count <= pull_count_next;
        st.held <= held_next;
        freq_step <= '0;
        // the rate wound up on the sideband would pull the loop off again
        if (false_lock) begin
          freq_step <= (fl_avg > 0) ? wide_t'(FL_STEP) : -wide_t'(FL_STEP);
          fl_avg <= '0;
          rate_acc <= '0;
        end
        // a failed confirmation run wound up a rate that pulling in would keep
        if (run_failed) begin
          rate_acc <= '0;
        end
        if (!cn0_valid || cn0_sum < 0) begin
          cn0 <= '0;
        end else if (cn0_sum > wide_t'(8'hFF)) begin
          cn0 <= '1;
        end else begin
          cn0 <= CN0_W'(cn0_sum);
        end
      end

      S_FREQ_STEP: begin
        freq_acc <= freq_acc + freq_step;
        code_lock <= code_lock_q || cn0_high;
        st.updates <= (st.updates == '1) ? st.updates : st.updates + 1'b1;
        // the pull-in bound holds only until phase lock is first declared
        loss <= cl_count_next >= cl_limit ||
            (!st.held && cfg.pull_limit != '0 && st.pull_count >= pull_bound);
        st.cl_count <= cl_count_next;
      end

      S_STEP_SAT: freq_acc <= saturate(freq_acc, FREQ_W);

      S_CARRIER: begin
        st.freq  <= FREQ_W'(freq_acc);
        st.rate  <= RATE_W'(rate_acc);
        freq_acc <= freq_acc + term[M_PLL_P];
      end

      S_CARRIER_SAT: freq_acc <= saturate(freq_acc, FREQ_W);

      // rnd(C, 24) as an add, then the shift and clamp
      S_DOPPLER: freq_acc <= wide_t'(PRODUCT_W'(freq_acc)) + (wide_t'(1) <<< (FREQ_FRAC - 1));

      S_DOPPLER_SAT: doppler <= DOPPLER_W'(saturate(freq_acc >>> FREQ_FRAC, DOPPLER_W));

      S_AID: begin
        carrier_word <= if_word(st.input_sel) + 32'(doppler);
      end

      S_CODE_AID: code_acc <= wide_t'(cfg.code_nominal) + term[M_AID];

      S_CODE_DLL: begin
        code_word <= 32'(code_acc + term[M_DLL]);
        st.code_word <= 32'(code_acc + term[M_DLL]);
        st.avg_p <= POWER_W'(avg_p);
        st.avg_n <= POWER_W'(avg_n);
        st.lp_d <= POWER_W'(lp_d);
        st.lp_p <= POWER_W'(lp_p);
        st.fl_avg <= FLL_AVG_W'(fl_avg);
        st.primed <= 1'b1;
        st.last_epoch <= dump_q.epoch_count;
      end

      default: ;
    endcase
  end

  drn_trk_lock u_lock (
      .cfg            (cfg),
      .st             (st),
      .phase_lock_q   (phase_lock_q),
      .pl_ok          (pl_ok),
      .pl_hold        (pl_hold),
      .fl_avg         (fl_avg),
      .cn0            (cn0),
      .pl_count_next  (pl_count_next),
      .fl_count_next  (fl_count_next),
      .cl_count_next  (cl_count_next),
      .cl_limit       (cl_limit),
      .phase_lock_next(phase_lock_next),
      .pull_count_next(pull_count_next),
      .held_next      (held_next),
      .false_lock     (false_lock),
      .cn0_high       (cn0_high)
  );

  // the lock filters are primed from one dump as well
  assign settled_lock = (UPDATE_COUNT_W + 1)'(st.updates) >= settle_limit(cfg.pl_k);
  assign run_failed = !phase_lock_q && st.pl_count != '0 && pl_count_next == '0 && !phase_lock_next;

  // pull-in fll gate with hysteresis on the previous cn0
  always_comb begin
    logic [CN0_W:0] weak_threshold;
    logic [CN0_W:0] cn0_previous;

    weak_threshold = (CN0_W + 1)'(cfg.weak_cn0);
    cn0_previous   = (CN0_W + 1)'(cn0_q);
    if ((UPDATE_COUNT_W + 1)'(st.updates) < settle_limit(cfg.cn0_k)) begin
      fll_gate_next = 1'b0;
    end else if (cn0_previous + (CN0_W + 1)'(GATE_ON_MARGIN) >= weak_threshold) begin
      fll_gate_next = 1'b1;
    end else if (cn0_previous + (CN0_W + 1)'(GATE_OFF_MARGIN) < weak_threshold) begin
      fll_gate_next = 1'b0;
    end else begin
      fll_gate_next = st.fll_gate;
    end
  end

  // scaled lock filters for the threshold product
  always_comb begin
    lock_power_scaled = OPERAND_W'(lp_p >> lock_shift);
  end

  always_comb begin
    state_out = st;
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) update_start |-> step == S_IDLE)
  else $error("drn_trk_loop: job started while busy");

  // the new soft amplitude lies between the previous one, which is root - soft_delta, and the root
  logic signed [ROOT_W+1:0] soft_moved;
  logic signed [ROOT_W+1:0] soft_step_size;
  logic soft_between;
  assign soft_step_size = (ROOT_W + 2)'(soft_delta);
  assign soft_moved = $signed({2'b0, st.soft_amp}) - $signed({2'b0, root}) + soft_step_size;
  assign soft_between = soft_step_size < 0 ? soft_moved <= 0 && soft_moved >= soft_step_size :
      soft_moved >= 0 && soft_moved <= soft_step_size;

  a_soft_amp_between :
  assert property (@(posedge clk) disable iff (!rst_n) step == S_NORM_SCALE |=> soft_between)
  else $error("drn_trk_loop: soft amplitude outside its previous value and the root");

  a_failed_run_clears_rate :
  assert property (@(posedge clk) disable iff (!rst_n) step == S_LOCKS && run_failed |=> rate_acc == '0)
  else $error("drn_trk_loop: rate kept after a failed confirmation run");
`endif

endmodule
