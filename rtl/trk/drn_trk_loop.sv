module drn_trk_loop
  import drn_pkg::*;
  import drn_trk_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // handover, attempt and code settings are used elsewhere
    input  trk_cfg_t               cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // dump update
    input  logic                   update_start,
    input  drn_dump_t              dump,
    input  trk_state_t             state_in,
    input  logic                   code_lock_in,
    input  logic                   phase_lock_in,
    input  logic                   fold,
    input  logic       [     31:0] fold_carrier,
    output trk_state_t             state_out,
    output logic       [     31:0] carrier_word,
    output logic       [     31:0] code_word,
    output logic       [CN0_W-1:0] cn0,
    output logic                   code_lock,
    output logic                   phase_lock,
    output logic                   loss,
    output logic                   done
);

  typedef enum logic [5:0] {
    S_IDLE,
    S_FOLD,
    S_ISSUE,
    S_WAIT_CORDIC,
    S_SUMS,
    S_GAIN_P,
    S_GAIN_W,
    S_GAIN_A,
    S_FLL_W,
    S_FLL_A,
    S_LOG_EXP,
    S_LOG_MANT,
    S_LOG_DIFF,
    S_CN0_MULT,
    S_RATE_PLL,
    S_RATE_FLL,
    S_FREQ_RATE,
    S_FREQ_PLL,
    S_FREQ_FLL,
    S_LOCKS,
    S_FREQ_STEP,
    S_CARRIER,
    S_DOPPLER,
    S_AID,
    S_DLL,
    S_DLL_WAIT,
    S_CODE_AID,
    S_CODE_DLL,
    S_DONE
  } step_e;

  typedef enum logic [TAG_W-1:0] {
    C_PROMPT = 3'd0,
    C_FIRST  = 3'd1,
    C_SECOND = 3'd2,
    C_EARLY  = 3'd3,
    C_LATE   = 3'd4,
    C_RATIO  = 3'd5
  } cordic_tag_e;

  typedef enum logic [3:0] {
    M_IP2   = 4'd0,
    M_QP2   = 4'd1,
    M_IN2   = 4'd2,
    M_QN2   = 4'd3,
    M_PLL_P = 4'd4,
    M_PLL_W = 4'd5,
    M_PLL_A = 4'd6,
    M_FLL_W = 4'd7,
    M_FLL_A = 4'd8,
    M_AID   = 4'd9,
    M_DLL   = 4'd10,
    M_PL    = 4'd11,
    M_CN0   = 4'd12
  } mult_tag_e;
  localparam int unsigned NUM_MULT_TAGS = 13;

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

  step_e step;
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

  // cordic
  logic cordic_valid;
  logic cordic_linear;
  logic cordic_costas;
  logic signed [CORDIC_IN_W-1:0] cordic_x;
  logic signed [CORDIC_IN_W-1:0] cordic_y;
  logic [TAG_W-1:0] cordic_tag;
  logic cordic_out_valid;
  logic [TAG_W-1:0] cordic_out_tag;
  logic signed [ANGLE_W-1:0] cordic_z;
  logic [MAG_W-1:0] cordic_mag;
  logic [5:0] cordic_have;
  logic signed [ANGLE_W-1:0] phi;
  logic signed [ANGLE_W-1:0] angle_first;
  logic signed [ANGLE_W-1:0] angle_second;
  logic signed [ANGLE_W-1:0] freq_error;
  logic [MAG_W-1:0] mag_early;
  logic [MAG_W-1:0] mag_late;
  logic signed [RATIO_W-1:0] ratio;
  logic ratio_zero;
  logic signed [ACC_W:0] i_second;
  logic signed [ACC_W:0] q_second;

  // multiplier
  logic signed [OPERAND_W-1:0] mult_a;
  logic signed [OPERAND_W-1:0] mult_b;
  logic mult_issue;
  mult_tag_e mult_tag;
  logic [SHIFT_W-1:0] mult_shift;
  logic [1:0] mult_valid_pipe;
  mult_tag_e mult_tag_pipe[2];
  logic [SHIFT_W-1:0] mult_shift_pipe[2];
  logic signed [PRODUCT_W-1:0] product;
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
  logic cn0_high;
  logic settled;
  logic [UPDATE_COUNT_W:0] settle_limit;
  logic lock_settled;
  logic [UPDATE_COUNT_W:0] lock_settle_limit;
  wide_t cn0_wide;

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
    top = (wide_t'(1) <<< (width - 1)) - 1;
    bottom = -(wide_t'(1) <<< (width - 1));
    if (value > top) begin
      return top;
    end else if (value < bottom) begin
      return bottom;
    end
    return value;
  endfunction

  function automatic logic [5:0] leading_one(wide_t value);
    logic [5:0] index;
    index = '0;
    for (int unsigned k = 0; k < POWER_W; k++) begin
      if (value[k]) begin
        index = 6'(k);
      end
    end
    return index;
  endfunction

  function automatic logic [LOG_W-1:0] log_value(logic [POWER_W-1:0] bits, logic [5:0] exponent);
    logic [7:0] mantissa;
    if (exponent >= 6'd8) begin
      mantissa = 8'(bits >> (exponent - 6'd8));
    end else begin
      mantissa = 8'(bits << (6'd8 - exponent));
    end
    return {exponent, 8'd0} + LOG_W'(mantissa) + LOG_W'(LOG_CORR[mantissa[7:4]]);
  endfunction

  function automatic logic [31:0] if_word(logic [INPUT_W-1:0] input_sel);
    return (int'(input_sel) < MAX_INPUTS) ? cfg.if_word[input_sel] : '0;
  endfunction


  assign gains = cfg.gains[phase_lock_q];

  drn_trk_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cordic_valid),
      .in_linear(cordic_linear),
      .in_costas(cordic_costas),
      .in_x     (cordic_x),
      .in_y     (cordic_y),
      .in_tag   (cordic_tag),
      .out_valid(cordic_out_valid),
      .out_tag  (cordic_out_tag),
      .out_z    (cordic_z),
      .out_mag  (cordic_mag)
  );

  drn_mult #(
      .A_W   (OPERAND_W),
      .B_W   (OPERAND_W),
      .SIGNED(1'b1)
  ) u_mult (
      .clk(clk),
      .a  (mult_a),
      .b  (mult_b),
      .p  (product)
  );

  // operand selection
  always_comb begin
    cordic_valid = 1'b0;
    cordic_linear = 1'b0;
    cordic_costas = 1'b0;
    cordic_x = '0;
    cordic_y = '0;
    cordic_tag = C_PROMPT;
    mult_issue = 1'b0;
    mult_a = '0;
    mult_b = '0;
    mult_tag = M_IP2;
    mult_shift = '0;

    case (step)
      S_ISSUE: begin
        cordic_valid = 1'b1;
        case (issue_index)
          3'd0: begin
            cordic_costas = 1'b1;
            cordic_x = CORDIC_IN_W'(dump_q.ip);
            cordic_y = CORDIC_IN_W'(dump_q.qp);
            cordic_tag = C_PROMPT;
            mult_issue = 1'b1;
            mult_a = dump_q.ip;
            mult_b = dump_q.ip;
            mult_tag = M_IP2;
          end
          3'd1: begin
            cordic_x = CORDIC_IN_W'(dump_q.ip_half);
            cordic_y = CORDIC_IN_W'(dump_q.qp_half);
            cordic_tag = C_FIRST;
            mult_issue = 1'b1;
            mult_a = dump_q.qp;
            mult_b = dump_q.qp;
            mult_tag = M_QP2;
          end
          3'd2: begin
            cordic_x = CORDIC_IN_W'(i_second);
            cordic_y = CORDIC_IN_W'(q_second);
            cordic_tag = C_SECOND;
            mult_issue = 1'b1;
            mult_a = dump_q.inoise;
            mult_b = dump_q.inoise;
            mult_tag = M_IN2;
          end
          3'd3: begin
            cordic_x = CORDIC_IN_W'(dump_q.ie);
            cordic_y = CORDIC_IN_W'(dump_q.qe);
            cordic_tag = C_EARLY;
            mult_issue = 1'b1;
            mult_a = dump_q.qnoise;
            mult_b = dump_q.qnoise;
            mult_tag = M_QN2;
          end
          default: begin
            cordic_x   = CORDIC_IN_W'(dump_q.il);
            cordic_y   = CORDIC_IN_W'(dump_q.ql);
            cordic_tag = C_LATE;
          end
        endcase
      end
      S_GAIN_P: begin
        cordic_valid = 1'b1;
        cordic_linear = 1'b1;
        cordic_x = CORDIC_IN_W'((MAG_W + 1)'(mag_early) + (MAG_W + 1)'(mag_late) >> 1);
        cordic_y = CORDIC_IN_W'(($signed({1'b0, mag_early}) - $signed({1'b0, mag_late})) >>> 1);
        cordic_tag = C_RATIO;
        mult_issue = 1'b1;
        mult_a = OPERAND_W'(phi);
        mult_b = OPERAND_W'(gains.pll_p.mant);
        mult_tag = M_PLL_P;
        mult_shift = gains.pll_p.shift;
      end
      S_GAIN_W: begin
        mult_issue = 1'b1;
        mult_a = OPERAND_W'(phi);
        mult_b = OPERAND_W'(gains.pll_w.mant);
        mult_tag = M_PLL_W;
        mult_shift = gains.pll_w.shift;
      end
      S_GAIN_A: begin
        mult_issue = 1'b1;
        mult_a = OPERAND_W'(phi);
        mult_b = OPERAND_W'(gains.pll_a.mant);
        mult_tag = M_PLL_A;
        mult_shift = gains.pll_a.shift;
      end
      S_FLL_W: begin
        mult_issue = 1'b1;
        mult_a = OPERAND_W'(freq_error);
        mult_b = OPERAND_W'(gains.fll_w.mant);
        mult_tag = M_FLL_W;
        mult_shift = gains.fll_w.shift;
      end
      S_FLL_A: begin
        mult_issue = 1'b1;
        mult_a = OPERAND_W'(freq_error);
        mult_b = OPERAND_W'(gains.fll_a.mant);
        mult_tag = M_FLL_A;
        mult_shift = gains.fll_a.shift;
      end
      S_LOG_DIFF: begin
        mult_issue = 1'b1;
        mult_a = lock_power_scaled;
        mult_b = OPERAND_W'(cfg.pl_thresh);
        mult_tag = M_PL;
      end
      S_CN0_MULT: begin
        mult_issue = 1'b1;
        mult_a = OPERAND_W'(log_ratio);
        mult_b = OPERAND_W'(CN0_SCALE);
        mult_tag = M_CN0;
        mult_shift = 5'd16;
      end
      S_AID: begin
        mult_issue = 1'b1;
        mult_a = doppler;
        mult_b = OPERAND_W'(AID_MANT);
        mult_tag = M_AID;
        mult_shift = AID_SHIFT;
      end
      S_DLL: begin
        mult_issue = cordic_have[C_RATIO];
        mult_a = ratio_zero ? '0 : OPERAND_W'(ratio);
        mult_b = OPERAND_W'(cfg.dll.mant);
        mult_tag = M_DLL;
        mult_shift = cfg.dll.shift;
      end
      default: ;
    endcase
  end

  // multiplier tag pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_valid_pipe <= '0;
    end else begin
      mult_valid_pipe <= {mult_valid_pipe[0], mult_issue};
    end
  end

  always_ff @(posedge clk) begin
    mult_tag_pipe[0]   <= mult_tag;
    mult_tag_pipe[1]   <= mult_tag_pipe[0];
    mult_shift_pipe[0] <= mult_shift;
    mult_shift_pipe[1] <= mult_shift_pipe[0];
    if (mult_valid_pipe[1]) begin
      term[mult_tag_pipe[1]] <= round_shift(product, mult_shift_pipe[1]);
    end
  end

  // cordic results
  always_ff @(posedge clk) begin
    if (cordic_out_valid) begin
      case (cordic_out_tag)
        C_PROMPT: phi <= cordic_z;
        C_FIRST:  angle_first <= cordic_z;
        C_SECOND: angle_second <= cordic_z;
        C_EARLY:  mag_early <= cordic_mag;
        C_LATE:   mag_late <= cordic_mag;
        default:  ratio <= cordic_z;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_have <= '0;
    end else if (update_start) begin
      cordic_have <= '0;
    end else if (cordic_out_valid) begin
      cordic_have[cordic_out_tag] <= 1'b1;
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
            step <= S_SUMS;
          end
        end
        S_SUMS: step <= S_GAIN_P;
        S_GAIN_P: step <= S_GAIN_W;
        S_GAIN_W: step <= S_GAIN_A;
        S_GAIN_A: step <= S_FLL_W;
        S_FLL_W: step <= S_FLL_A;
        S_FLL_A: step <= S_LOG_EXP;
        S_LOG_EXP: step <= S_LOG_MANT;
        S_LOG_MANT: step <= S_LOG_DIFF;
        S_LOG_DIFF: step <= S_CN0_MULT;
        S_CN0_MULT: step <= S_RATE_PLL;
        S_RATE_PLL: step <= S_RATE_FLL;
        S_RATE_FLL: step <= S_FREQ_RATE;
        S_FREQ_RATE: step <= S_FREQ_PLL;
        S_FREQ_PLL: step <= S_FREQ_FLL;
        S_FREQ_FLL: step <= S_LOCKS;
        S_LOCKS: step <= S_FREQ_STEP;
        S_FREQ_STEP: step <= S_CARRIER;
        S_CARRIER: step <= S_DOPPLER;
        S_DOPPLER: step <= S_AID;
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
        end
      end

      // host update folding
      S_FOLD: begin
        i_second <= (ACC_W + 1)'(dump_q.ip) - (ACC_W + 1)'(dump_q.ip_half);
        q_second <= (ACC_W + 1)'(dump_q.qp) - (ACC_W + 1)'(dump_q.qp_half);
        if (fold) begin
          st.freq <= freq_from_word(fold_carrier - if_word(st.input_sel));
          st.rate <= '0;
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

      // filter updates
      S_GAIN_W: begin
        if (st.primed) begin
          avg_p <= wide_t'(st.avg_p) + (avg_p >>> cfg.cn0_k);
          avg_n <= wide_t'(st.avg_n) + (avg_n >>> cfg.cn0_k);
          lp_d  <= wide_t'(st.lp_d) + (lp_d >>> cfg.pl_k);
          lp_p  <= wide_t'(st.lp_p) + (lp_p >>> cfg.pl_k);
        end else begin
          avg_p <= power_p;
          avg_n <= power_n;
          lp_d  <= power_d;
          lp_p  <= power_p;
        end
        fl_avg <= (FLL_AVG_W + 2)'(st.fl_avg) + (fl_avg >>> cfg.fl_k);
      end

      S_GAIN_A: begin
        excess <= avg_p - avg_n;
      end

      // log domain c/n0 and lock scaling
      S_LOG_EXP: begin
        exp_excess <= leading_one(excess);
        exp_noise  <= leading_one(avg_n);
        exp_lock   <= leading_one(lp_p);
        cn0_valid  <= excess > 0 && avg_n != '0;
      end

      S_LOG_MANT: begin
        log_excess <= log_value(POWER_W'(excess), exp_excess);
        log_noise  <= log_value(POWER_W'(avg_n), exp_noise);
        lock_shift <= (exp_lock > 6'(LOCK_SCALE_MSB)) ? exp_lock - 6'(LOCK_SCALE_MSB) : '0;
      end

      S_LOG_DIFF: begin
        log_ratio <= $signed({1'b0, log_excess}) - $signed({1'b0, log_noise});
      end

      S_CN0_MULT: ;

      // loop filter
      S_RATE_PLL:  rate_acc <= wide_t'(st.rate) + term[M_PLL_A];
      S_RATE_FLL:  rate_acc <= saturate(rate_acc + term[M_FLL_A], RATE_W);
      S_FREQ_RATE: freq_acc <= wide_t'(st.freq) + rate_acc;
      S_FREQ_PLL:  freq_acc <= freq_acc + term[M_PLL_W];
      S_FREQ_FLL:  freq_acc <= saturate(freq_acc + term[M_FLL_W], FREQ_W);

      // lock detectors
      S_LOCKS: begin
        phase_lock  <= phase_lock_next;
        st.pl_count <= pl_count_next;
        st.fl_count <= fl_count_next;
        freq_step   <= '0;
        if (false_lock) begin
          freq_step <= (fl_avg > 0) ? wide_t'(FL_STEP) : -wide_t'(FL_STEP);
          fl_avg <= '0;
        end
        if (!cn0_valid || cn0_wide < 0) begin
          cn0 <= '0;
        end else if (cn0_wide > wide_t'(8'hFF)) begin
          cn0 <= '1;
        end else begin
          cn0 <= CN0_W'(cn0_wide);
        end
      end

      S_FREQ_STEP: begin
        freq_acc <= saturate(freq_acc + freq_step, FREQ_W);
        code_lock <= code_lock_q || cn0_high;
        st.updates <= (st.updates == '1) ? st.updates : st.updates + 1'b1;
        loss <= cl_count_next >= cl_limit;
        st.cl_count <= cl_count_next;
      end

      S_CARRIER: begin
        st.freq  <= FREQ_W'(freq_acc);
        st.rate  <= RATE_W'(rate_acc);
        freq_acc <= saturate(freq_acc + term[M_PLL_P], FREQ_W);
      end

      S_DOPPLER: begin
        doppler <=
            DOPPLER_W'(saturate(round_shift(PRODUCT_W'(freq_acc), 5'(FREQ_FRAC)), DOPPLER_W));
      end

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

  // lock decisions of this update
  always_comb begin
    logic pl_ok;
    logic bias;
    logic signed [FLL_AVG_W+1:0] fl_magnitude;

    // the lock filters are primed from one dump as well
    lock_settle_limit = (cfg.pl_k >= 4'd7) ? (UPDATE_COUNT_W + 1)'(255) :
        (UPDATE_COUNT_W + 1)'(2) << cfg.pl_k;
    lock_settled = (UPDATE_COUNT_W + 1)'(st.updates) >= lock_settle_limit;
    pl_ok = lock_settled && lp_p != '0 && (wide_t'(lock_diff_scaled) <<< 16) > term[M_PL];
    if (pl_ok) begin
      pl_count_next = (st.pl_count >= cfg.pl_confirm) ? cfg.pl_confirm : st.pl_count + 1'b1;
    end else if (st.pl_count == '0) begin
      pl_count_next = '0;
    end else if (st.pl_count > cfg.pl_confirm) begin
      pl_count_next = cfg.pl_confirm;
    end else begin
      pl_count_next = st.pl_count - 1'b1;
    end

    fl_magnitude = (fl_avg < 0) ? -fl_avg : fl_avg;
    bias = phase_lock_q && fl_magnitude > (FLL_AVG_W + 2)'(cfg.fl_thresh);
    if (!bias) begin
      fl_count_next = '0;
    end else if (st.fl_count == '1) begin
      fl_count_next = st.fl_count;
    end else begin
      fl_count_next = st.fl_count + 1'b1;
    end
    false_lock = cfg.fl_confirm != '0 && fl_count_next == cfg.fl_confirm;
    if (false_lock) begin
      fl_count_next = '0;
      pl_count_next = '0;
    end

    if (pl_count_next == cfg.pl_confirm) begin
      phase_lock_next = 1'b1;
    end else if (pl_count_next == '0) begin
      phase_lock_next = 1'b0;
    end else begin
      phase_lock_next = phase_lock_q;
    end

    cn0_wide = term[M_CN0] + wide_t'(CN0_OFFSET);
    // averages primed from one dump need 2^(CN0_K+1) updates before they are trusted
    settle_limit = (cfg.cn0_k >= 4'd7) ? (UPDATE_COUNT_W + 1)'(255) :
        (UPDATE_COUNT_W + 1)'(2) << cfg.cn0_k;
    settled = (UPDATE_COUNT_W + 1)'(st.updates) >= settle_limit;
    cn0_high = cn0 >= cfg.cl_thresh && settled;
    cl_limit = (cfg.cl_limit == '0) ? CL_COUNT_W'(1) : cfg.cl_limit;
    if (cn0_high || !settled) begin
      cl_count_next = '0;
    end else if (st.cl_count == '1) begin
      cl_count_next = st.cl_count;
    end else begin
      cl_count_next = st.cl_count + 1'b1;
    end
  end

  // scaled lock filters for the threshold product
  always_comb begin
    lock_diff_scaled  = OPERAND_W'(lp_d >>> lock_shift);
    lock_power_scaled = OPERAND_W'(lp_p >> lock_shift);
  end

  always_comb begin
    state_out = st;
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) update_start |-> step == S_IDLE)
  else $error("drn_trk_loop: job started while busy");
  a_mult_unused_tag :
  assert property (@(posedge clk) disable iff (!rst_n) mult_issue |-> int'(mult_tag) < NUM_MULT_TAGS)
  else $error("drn_trk_loop: bad multiplier tag");
`endif

endmodule
