package drn_acq_pkg;

  import drn_pkg::*;

  // frequency words, 2^-32 cycles per sample at 61.38 MS/s
  localparam logic [31:0] BIN_WORD = 32'd43_733;
  localparam logic [31:0] HALF_BIN_WORD = 32'd21_866;
  localparam logic [31:0] QUARTER_BIN_WORD = 32'd10_933;

  // refinement thresholds on 64 |R' - L'| in units of P'
  localparam int unsigned REFINE_QUARTER = 13;
  localparam int unsigned REFINE_HALF = 44;

  // code-phase refinement thresholds on 64 |T' - E'| in units of P', one per half sample
  localparam int unsigned CODE_REFINE_1 = 7;
  localparam int unsigned CODE_REFINE_2 = 22;
  localparam int unsigned CODE_REFINE_3 = 43;
  localparam int unsigned CODE_REFINE_4 = 74;

  // widths
  localparam int unsigned LANE_ACC_W = 13;
  localparam int unsigned PART_W = 8;
  localparam int unsigned FFT_W = 14;
  localparam int unsigned TWIDDLE_W = 16;
  localparam int unsigned CELL_W = 24;
  localparam logic [CELL_W-1:0] CELL_MAX = '1;
  localparam int unsigned BIN_W = 5;
  localparam int unsigned WINDOW_PARTIALS = 20;
  localparam int unsigned PARTIAL_SLOTS = 40;
  localparam int unsigned PART_SLOT_W = 6;
  localparam int unsigned LANES_PER_WORD = 16;
  localparam int unsigned WORD_W = 256;
  localparam int unsigned DRIFT_W = 16;
  localparam int unsigned DRIFT_BASE_W = 20;
  localparam int unsigned RATE_W = 24;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned MAX_NONCOH = 10;
  localparam int unsigned PASS_OVERLAP = 8;
  localparam int unsigned EDGE_MARGIN = 4;
  localparam int unsigned CODE_WORDS = 640;
  localparam int unsigned CODE_WORD_W = 16;
  localparam int unsigned CODE_ADDR_W = 10;
  localparam int unsigned PHASE_COUNTS = 61_380;

  // code rate R = (F x 853079) >> 20, in 2^-36 input samples per input sample
  localparam logic [19:0] RATE_FACTOR = 20'd853_079;

  // register reset values
  localparam logic [2:0] PARTIAL_SHIFT_RESET = 3'd2;
  localparam logic [4:0] POWER_SHIFT_RESET = 5'd5;
  localparam logic [DRIFT_W-1:0] DRIFT_RESET = 16'd20_460;
  localparam logic [15:0] SEARCH_ALPHA_RESET = 16'h0300;
  localparam logic [15:0] SEARCH_BETA_RESET = 16'h0100;
  localparam logic [15:0] VERIFY_ALPHA_RESET = 16'h0280;
  localparam logic [15:0] EDGE_ALPHA_RESET = 16'h0366;
  localparam logic [3:0] EDGE_NONCOH_RESET = 4'd5;
  localparam logic [31:0] MAX_AGE_RESET = 32'd3_069_000;
  localparam logic [3:0] RESEARCH_NONCOH_RESET = 4'd4;
  localparam logic [15:0] RESEARCH_ALPHA_RESET = 16'h0800;
  localparam logic [15:0] RESEARCH_BETA_RESET = 16'h0180;

  typedef struct packed {
    drn_acq_req_t req;
    logic [COUNT_W-1:0] phase_count;
  } acq_job_t;

  typedef enum logic [1:0] {
    PASS_SEARCH = 2'd0,
    PASS_VERIFY = 2'd1
  } pass_kind_e;

  typedef struct packed {
    pass_kind_e kind;
    logic [PHASE_W-1:0] tau0;
    logic [3:0] noncoh;
  } pass_desc_t;

  localparam int unsigned PAIR_W = 9;

  typedef struct packed {
    pass_kind_e kind;
    logic [PHASE_W-1:0] tau0;
    logic first_window;
    logic last_window;
    logic pass_end;
    logic [PAIR_W-1:0] pair;
    logic [DRIFT_BASE_W-1:0] drift_base;
  } block_info_t;

  typedef struct packed {
    logic valid;
    logic [CELL_W-1:0] value;
    logic [PAIR_W:0] addr;
    logic [BIN_W-1:0] bin;
  } cell_t;

  typedef struct packed {
    pass_kind_e kind;
    logic [PHASE_W-1:0] tau0;
    cell_t peak;
    cell_t box;
    logic [CELL_W-1:0] second;
    logic [CELL_W-1:0] floor;
  } det_result_t;

  typedef enum logic [2:0] {
    OUTCOME_NONE      = 3'd0,
    OUTCOME_NOT_FOUND = 3'd1,
    OUTCOME_FOUND     = 3'd2,
    OUTCOME_VERIFIED  = 3'd3,
    OUTCOME_REJECTED  = 3'd4,
    OUTCOME_STALE     = 3'd5,
    OUTCOME_ABORTED   = 3'd6
  } acq_outcome_e;

  typedef struct packed {
    acq_outcome_e outcome;
    logic edge_alias;
    logic reused;
    logic handed_over;
    logic research;
    logic [PRN_W-1:0] prn;
    logic [CHANNEL_W-1:0] channel;
    logic [PHASE_W-1:0] phase;
    logic signed [CODE_FINE_W-1:0] code_fine;
    logic [31:0] doppler;
    logic [CELL_W-1:0] peak;
    logic [CELL_W-1:0] second;
    logic [CELL_W-1:0] floor;
    logic [COUNT_W-1:0] capture_count;
    logic [31:0] age;
    logic [31:0] cycles;
  } acq_result_t;

  typedef struct packed {
    logic [DRIFT_W-1:0] drift;
    logic [2:0] partial_shift;
    logic [4:0] power_shift;
    logic [15:0] verify_alpha;
    logic [15:0] edge_alpha;
    logic [3:0] edge_noncoh;
    logic [31:0] max_age;
    logic [3:0] research_noncoh;
    logic [15:0] research_alpha;
    logic [15:0] research_beta;
  } acq_cfg_t;

  // twiddles round(16384 cos(2 pi k / 32)) and round(-16384 sin(2 pi k / 32))
  localparam logic signed [15:0][TWIDDLE_W-1:0] TWIDDLE_COS = '{
      -16'sd16069,
      -16'sd15137,
      -16'sd13623,
      -16'sd11585,
      -16'sd9102,
      -16'sd6270,
      -16'sd3196,
      16'sd0,
      16'sd3196,
      16'sd6270,
      16'sd9102,
      16'sd11585,
      16'sd13623,
      16'sd15137,
      16'sd16069,
      16'sd16384
  };
  localparam logic signed [15:0][TWIDDLE_W-1:0] TWIDDLE_SIN = '{
      -16'sd3196,
      -16'sd6270,
      -16'sd9102,
      -16'sd11585,
      -16'sd13623,
      -16'sd15137,
      -16'sd16069,
      -16'sd16384,
      -16'sd16069,
      -16'sd15137,
      -16'sd13623,
      -16'sd11585,
      -16'sd9102,
      -16'sd6270,
      -16'sd3196,
      16'sd0
  };

  function automatic logic [BIN_W-1:0] bit_reverse(logic [BIN_W-1:0] value);
    logic [BIN_W-1:0] result;
    for (int unsigned b = 0; b < BIN_W; b++) begin
      result[b] = value[BIN_W-1-b];
    end
    return result;
  endfunction

endpackage
