package drn_corr_pkg;

  import drn_pkg::*;

  localparam int unsigned LO_INDEX_W = 4;
  localparam int unsigned LO_W = 4;
  localparam int unsigned PRODUCT_W = 2 * LO_W;
  localparam int unsigned WIPE_W = PRODUCT_W + 1;
  localparam int unsigned HISTORY = 6;
  localparam int unsigned FILL_W = 3;
  localparam int unsigned NOISE_W = 23;
  localparam logic [CHIP_W-1:0] HALF_CHIP = CHIP_W'(CODE_LENGTH / 2);
  localparam logic [CHIP_W-1:0] BLANK_MAX = '1;
  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  typedef enum logic [1:0] {
    SLOT_IDLE  = 2'd0,
    SLOT_ARMED = 2'd1,
    SLOT_RUN   = 2'd2
  } drn_slot_state_e;

  typedef enum logic [1:0] {
    MBOX_EMPTY  = 2'd0,
    MBOX_FULL   = 2'd1,
    MBOX_ACKING = 2'd2
  } drn_mbox_state_e;

  // one early-chip history entry
  typedef struct packed {
    logic chip;
    logic epoch;
    logic half;
  } drn_corr_tap_t;

  // slot context, numeric fields
  typedef struct packed {
    drn_slot_state_e state;
    logic [GEN_W-1:0] gen;
    logic [INPUT_W-1:0] input_sel;
    logic [1:0] spacing;
    logic [COUNT_W-1:0] start_count;
    logic [31:0] carrier_phase;
    logic [31:0] carrier_cycles;
    logic [31:0] carrier_word;
    logic [31:0] code_phase;
    logic [31:0] code_word;
    logic pending;
    logic [31:0] pending_carrier;
    logic [31:0] pending_code;
    logic [CN0_W-1:0] cn0;
    logic [LOCK_W-1:0] lock;
    logic [31:0] epoch;
    drn_corr_tap_t [HISTORY-1:0] history;
    logic advanced;
    logic [FILL_W-1:0] fill;
  } drn_corr_nco_t;

  // slot context, accumulators
  typedef struct packed {
    logic signed [ACC_W-1:0] ie;
    logic signed [ACC_W-1:0] qe;
    logic signed [ACC_W-1:0] ip;
    logic signed [ACC_W-1:0] qp;
    logic signed [ACC_W-1:0] il;
    logic signed [ACC_W-1:0] ql;
    logic signed [ACC_W-1:0] inoise;
    logic signed [ACC_W-1:0] qnoise;
    logic signed [ACC_W-1:0] ip_half;
    logic signed [ACC_W-1:0] qp_half;
    logic [CHIP_W-1:0] blanked;
  } drn_corr_acc_t;

  // measurement latch of one slot
  typedef struct packed {
    logic active;
    logic [GEN_W-1:0] gen;
    logic [31:0] epoch;
    logic [CHIP_W-1:0] chip;
    logic [31:0] code_fraction;
    logic [31:0] carrier_cycles;
    logic [31:0] carrier_fraction;
    logic [31:0] carrier_word;
    logic [CN0_W-1:0] cn0;
    logic [LOCK_W-1:0] lock;
  } drn_corr_meas_t;

  localparam int unsigned NUM_ACC = 8;

  typedef logic signed [WIPE_W-1:0] drn_corr_wipe_t;
  typedef logic signed [ACC_W:0] drn_corr_sum_t;

  // mailbox entry as a visit applies it, the slot standing for the channel
  typedef struct packed {
    drn_mbox_op_e op;
    logic [GEN_W-1:0] gen;
    logic [INPUT_W-1:0] input_sel;
    drn_code_t code;
    logic [31:0] carrier_word;
    logic [31:0] code_word;
    logic [COUNT_W-1:0] start_count;
    logic [31:0] code_fraction;
    logic [1:0] spacing;
    logic [CN0_W-1:0] cn0;
    logic [LOCK_W-1:0] lock;
  } drn_corr_cmd_t;

  // stage 4 hand-off to the accumulator stages
  typedef struct packed {
    logic ctx_valid;
    logic arm;
    logic blank;
    logic early;
    drn_corr_tap_t prompt;
    logic prompt_valid;
    logic late_chip;
    logic late_valid;
    logic [GEN_W-1:0] gen;
    logic [31:0] epoch;
  } drn_corr_accum_in_t;

  // stage 4 hand-off to the measurement latch, values from before the advance
  typedef struct packed {
    logic [GEN_W-1:0] gen;
    logic [31:0] epoch;
    logic [CHIP_W-1:0] index;
    logic [31:0] code_phase;
    logic [31:0] carrier_cycles;
    logic [31:0] carrier_phase;
    logic [31:0] carrier_word;
    logic [CN0_W-1:0] cn0;
    logic [LOCK_W-1:0] lock;
  } drn_corr_meas_in_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    drn_mbox_ack_t ack;
  } drn_corr_ack_t;

  typedef struct packed {
    drn_slot_state_e state;
    logic [GEN_W-1:0] gen;
    logic [31:0] epoch;
  } drn_corr_status_t;

  // local oscillator, 16 phase steps centred on (k + 1/2) x 22.5 degrees
  function automatic logic signed [LO_W-1:0] lo_cos(logic [LO_INDEX_W-1:0] index);
    logic signed [LO_W-1:0] result;
    case (index)
      4'd0, 4'd15: result = 4'sd7;
      4'd1, 4'd14: result = 4'sd6;
      4'd2, 4'd13: result = 4'sd4;
      4'd3, 4'd12: result = 4'sd1;
      4'd4, 4'd11: result = -4'sd1;
      4'd5, 4'd10: result = -4'sd4;
      4'd6, 4'd9: result = -4'sd6;
      default: result = -4'sd7;
    endcase
    return result;
  endfunction

  function automatic logic signed [LO_W-1:0] lo_sin(logic [LO_INDEX_W-1:0] index);
    return lo_cos(index - 4'd4);
  endfunction

endpackage
