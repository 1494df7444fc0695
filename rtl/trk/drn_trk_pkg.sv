package drn_trk_pkg;

  import drn_pkg::*;

  localparam int unsigned ANGLE_W = 20;
  localparam int unsigned RATIO_W = 20;
  localparam int unsigned MAG_W = 28;
  localparam int unsigned CORDIC_IN_W = 26;
  localparam int unsigned CORDIC_STAGES = 16;
  localparam int unsigned TAG_W = 3;

  localparam int unsigned OPERAND_W = 24;
  localparam int unsigned PRODUCT_W = 2 * OPERAND_W;
  localparam int unsigned WIDE_W = 50;
  localparam int unsigned FREQ_W = 48;
  localparam int unsigned RATE_W = 40;
  localparam int unsigned POWER_W = 48;
  localparam int unsigned FLL_AVG_W = 24;
  localparam int unsigned LOG_W = 14;
  localparam int unsigned PL_COUNT_W = 8;
  localparam int unsigned CL_COUNT_W = 10;
  localparam int unsigned FL_COUNT_W = 8;
  localparam int unsigned UPDATE_COUNT_W = 8;
  localparam int unsigned PULL_COUNT_W = 11;
  localparam int unsigned ATTEMPT_W = 4;
  localparam int unsigned FREQ_FRAC = 24;
  localparam int unsigned DOPPLER_W = 24;

  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned FILTER_SHIFT_W = 4;
  localparam int unsigned MARGIN_W = 24;
  localparam int unsigned AGE_LIMIT_W = 25;

  // carrier aiding and code period constants (carrier / chip rate = 118)
  localparam logic [MANT_W-1:0] AID_MANT = 16'd35545;
  localparam logic [SHIFT_W-1:0] AID_SHIFT = 5'd22;
  localparam logic [OPERAND_W-1:0] PERIOD_DOPPLER = 24'd798980;
  localparam logic [MANT_W-1:0] CN0_SCALE = 16'd3083;
  // pull-in fll gate on from 1 dB below WEAK_CN0, off below 3 dB below it, units of 0.25 dB-Hz
  localparam int unsigned GATE_ON_MARGIN = 4;
  localparam int unsigned GATE_OFF_MARGIN = 12;
  localparam int unsigned CN0_OFFSET = 120;
  localparam logic signed [FREQ_W-1:0] FL_STEP = 48'sd586979423574;
  // 2^14 x 16 / (2 pi): 2^-16 rad to 2^-20 cycle
  localparam logic [MANT_W-1:0] NORM_SCALE = 16'd41722;
  localparam logic [SHIFT_W-1:0] NORM_SHIFT = 5'd14;
  localparam int unsigned ROOT_W = POWER_W / 2;

  // soft amplitude averaged over up to 2^SOFT_K updates
  localparam int unsigned SOFT_K = 8;

  // soft prompt scale, 10,240 x 2^12 / (65 + 2m) for the 5 bits m below the amplitude's leading one
  localparam int unsigned SOFT_MANT_W = 5;
  localparam int unsigned SOFT_FACTOR_W = 21;
  localparam int unsigned SOFT_SHIFT_BIAS = 6;
  localparam logic [SOFT_FACTOR_W-1:0] SOFT_NORM[32] = '{
      21'd645278,
      21'd626016,
      21'd607870,
      21'd590747,
      21'd574562,
      21'd559241,
      21'd544715,
      21'd530925,
      21'd517815,
      21'd505338,
      21'd493448,
      21'd482104,
      21'd471270,
      21'd460913,
      21'd451000,
      21'd441506,
      21'd432402,
      21'd423667,
      21'd415278,
      21'd407214,
      21'd399458,
      21'd391991,
      21'd384799,
      21'd377865,
      21'd371177,
      21'd364722,
      21'd358488,
      21'd352463,
      21'd346637,
      21'd341000,
      21'd335544,
      21'd330260
  };

  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    logic [MANT_W-1:0]  mant;
  } trk_gain_t;

  typedef struct packed {
    trk_gain_t pll_p;
    trk_gain_t pll_w;
    trk_gain_t pll_a;
    trk_gain_t fll_w;
    trk_gain_t fll_a;
  } trk_gain_set_t;

  typedef struct packed {
    trk_gain_set_t [1:0] gains;
    trk_gain_t [1:0] dll;
    logic [CN0_W-1:0] weak_cn0;
    logic [FILTER_SHIFT_W-1:0] cn0_k;
    logic [FILTER_SHIFT_W-1:0] pl_k;
    logic [FILTER_SHIFT_W-1:0] fl_k;
    logic [15:0] pl_thresh;
    logic [15:0] pl_hold;
    logic [PL_COUNT_W-1:0] pl_confirm;
    logic [CN0_W-1:0] cl_thresh;
    logic [CL_COUNT_W-1:0] cl_limit;
    logic [PULL_COUNT_W-1:0] pull_limit;
    logic [ANGLE_W-1:0] fl_thresh;
    logic [FL_COUNT_W-1:0] fl_confirm;
    logic [ATTEMPT_W-1:0] max_attempts;
    logic [MARGIN_W-1:0] ho_margin;
    logic [1:0] ho_spacing;
    logic [31:0] code_nominal;
    logic [MAX_INPUTS-1:0][31:0] if_word;
  } trk_cfg_t;

  // dump update steps and operand tags
  typedef enum logic [5:0] {
    S_IDLE,
    S_FOLD,
    S_ISSUE,
    S_WAIT_CORDIC,
    S_WAIT_ROOT,
    S_NORM_ISSUE,
    S_NORM_WAIT,
    S_NORM_SCALE,
    S_NORM_PRODUCT,
    S_SUMS,
    S_GAIN_P,
    S_GAIN_W,
    S_FILTER,
    S_GAIN_A,
    S_FLL_W,
    S_FLL_A,
    S_LOG_EXP,
    S_LOG_MANT,
    S_LOG_SUM,
    S_LOG_DIFF,
    S_CN0_MULT,
    S_RATE_PLL,
    S_RATE_FLL,
    S_RATE_SAT,
    S_FREQ_RATE,
    S_FREQ_PLL,
    S_FREQ_FLL,
    S_FREQ_SAT,
    S_LOCKS,
    S_FREQ_STEP,
    S_STEP_SAT,
    S_CARRIER,
    S_CARRIER_SAT,
    S_DOPPLER,
    S_DOPPLER_SAT,
    S_AID,
    S_DLL,
    S_DLL_WAIT,
    S_CODE_AID,
    S_CODE_DLL,
    S_DONE
  } trk_step_e;

  typedef enum logic [TAG_W-1:0] {
    C_PROMPT = 3'd0,
    C_FIRST  = 3'd1,
    C_SECOND = 3'd2,
    C_EARLY  = 3'd3,
    C_LATE   = 3'd4,
    C_RATIO  = 3'd5,
    C_NORM   = 3'd6
  } trk_cordic_tag_e;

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
    M_CN0   = 4'd12,
    M_NORM  = 4'd13,
    M_HOLD  = 4'd14
  } trk_mult_tag_e;
  localparam int unsigned NUM_MULT_TAGS = 15;

  // one loop-state RAM word per channel
  typedef struct packed {
    logic [INPUT_W-1:0] input_sel;
    logic [PRN_W-1:0] prn;
    drn_code_t code;
    logic [1:0] spacing;
    logic signed [FREQ_W-1:0] freq;
    logic signed [RATE_W-1:0] rate;
    logic [POWER_W-1:0] avg_p;
    logic [POWER_W-1:0] avg_n;
    logic signed [POWER_W-1:0] lp_d;
    logic [POWER_W-1:0] lp_p;
    logic signed [FLL_AVG_W-1:0] fl_avg;
    logic [PL_COUNT_W-1:0] pl_count;
    logic [CL_COUNT_W-1:0] cl_count;
    logic [FL_COUNT_W-1:0] fl_count;
    logic [UPDATE_COUNT_W-1:0] updates;
    logic [PULL_COUNT_W-1:0] pull_count;
    logic held;
    logic fll_gate;
    logic primed;
    logic [ROOT_W-1:0] soft_amp;
    logic [31:0] code_word;
    logic [COUNT_W-1:0] last_epoch;
  } trk_state_t;

  // counters kept in the register block
  typedef enum logic [2:0] {
    CNT_STALE_DUMPS  = 3'd0,
    CNT_HO_DISCARDED = 3'd1,
    CNT_HO_TOO_OLD   = 3'd2,
    CNT_LOSSES       = 3'd3,
    CNT_RELEASES     = 3'd4,
    CNT_SLIPS        = 3'd5
  } trk_counter_e;
  localparam int unsigned NUM_COUNTERS = 6;

  typedef struct packed {
    logic [GEN_W-1:0] gen;
    logic active;
    logic code_lock;
    logic phase_lock;
    logic sense;
    logic [ATTEMPT_W-1:0] attempts;
    logic [CN0_W-1:0] cn0;
    logic research;
    logic loss;
    drn_ho_status_e outcome;
    logic released;
    logic research_waiting;
  } trk_status_t;

  // sequencer actions on the channel flops in one cycle
  typedef struct packed {
    logic bump;
    logic bump_start;
    logic [CHANNEL_W-1:0] bump_channel;
    logic start_host;
    logic loss_take;
    logic update_write;
    logic update_loss;
    logic [CHANNEL_W-1:0] job_channel;
    logic [CN0_W-1:0] cn0;
    logic code_lock;
    logic phase_lock;
    logic research_take;
    logic [CHANNEL_W-1:0] research_channel;
    logic mbox_fire;
    logic [CHANNEL_W-1:0] mbox_channel;
    logic fail_take;
    logic [CHANNEL_W-1:0] fail_channel;
    drn_ho_status_e fail_status;
  } trk_chan_action_t;

  // host command waiting for its acknowledge
  typedef struct packed {
    logic valid;
    drn_mbox_op_e op;
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [1:0] skip;
  } trk_host_wait_t;

  typedef struct packed {
    logic valid;
    drn_cmd_done_t done;
  } trk_done_slot_t;

  // carrier word relative to the IF, clamped to 24 bits, as a frequency state
  function automatic logic signed [FREQ_W-1:0] freq_from_word(logic signed [31:0] word);
    logic signed [DOPPLER_W-1:0] doppler;
    if (word > 32'sd8388607) begin
      doppler = 24'sd8388607;
    end else if (word < -32'sd8388608) begin
      doppler = -24'sd8388608;
    end else begin
      doppler = DOPPLER_W'(word);
    end
    return FREQ_W'(doppler) <<< FREQ_FRAC;
  endfunction

  // update count from which a filter primed from one dump is trusted
  function automatic logic [UPDATE_COUNT_W:0] settle_limit(logic [FILTER_SHIFT_W-1:0] shift);
    return (shift >= 4'd7) ? (UPDATE_COUNT_W + 1)'(255) : (UPDATE_COUNT_W + 1)'(2) << shift;
  endfunction

  // rnd(freq, 24) as a signed carrier word offset
  function automatic logic signed [31:0] doppler_word(logic signed [FREQ_W-1:0] freq);
    logic signed [FREQ_W:0] rounded;
    rounded = (FREQ_W + 1)'(freq) + (FREQ_W + 1)'(1 << (FREQ_FRAC - 1));
    return 32'(rounded >>> FREQ_FRAC);
  endfunction

endpackage
