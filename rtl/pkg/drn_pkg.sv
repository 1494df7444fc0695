package drn_pkg;

  // shared constants, not all of them used by every build or unit
  /* verilator lint_off UNUSEDPARAM */

  // build configuration
  typedef struct packed {
    int unsigned num_inputs;
    int unsigned num_engines;
    int unsigned num_channels;
    int unsigned num_lanes;
    int unsigned axi_addr_width;
  } drn_cfg_t;

  localparam drn_cfg_t DRN_CFG_LARGE = '{
      num_inputs: 3,
      num_engines: 8,
      num_channels: 80,
      num_lanes: 1024,
      axi_addr_width: 40
  };

  localparam drn_cfg_t DRN_CFG_SMALL = '{
      num_inputs: 1,
      num_engines: 2,
      num_channels: 20,
      num_lanes: 256,
      axi_addr_width: 40
  };

  // sizes fixed across builds
  localparam int unsigned MAX_INPUTS = 3;
  localparam int unsigned MAX_CHANNELS = 80;
  localparam int unsigned INPUT_W = 2;
  localparam int unsigned CHANNEL_W = 7;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned SLOTS_PER_ENGINE = 10;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned COUNT_W = 64;
  localparam int unsigned PRN_W = 6;

  // signal
  localparam int unsigned SAMPLE_PERIOD = 10;
  localparam int unsigned SAMPLES_PER_MS = 61_380;
  localparam int unsigned SAMPLES_PER_SECOND = 61_380_000;
  localparam int unsigned SNAP_SAMPLES_PER_MS = 20_460;
  localparam int unsigned SNAP_DECIMATION = 3;
  // snapshot sample k of a capture starting at count S is centred on input sample
  // S + 3k + SNAP_GROUP_DELAY
  localparam int unsigned SNAP_GROUP_DELAY = 2;
  localparam int unsigned CODE_LENGTH = 10_230;
  localparam int unsigned HALF_CHIP_PHASES = 20_460;
  localparam int unsigned PARTIAL_SAMPLES = 1_023;
  localparam int unsigned LFSR_W = 14;
  localparam int unsigned CHIP_W = 14;

  // frame
  localparam int unsigned FRAME_SYMBOLS = 1_000;
  localparam int unsigned SYNC_SYMBOLS = 16;
  localparam logic [15:0] SYNC_PATTERN = 16'b1110_1011_1001_0000;
  localparam int unsigned STATUS_SYMBOLS = 12;
  localparam int unsigned CODEWORD_OFFSET = SYNC_SYMBOLS + STATUS_SYMBOLS;
  localparam int unsigned CODEWORD_SYMBOLS = 972;
  localparam int unsigned SOFT_W = 6;
  localparam int unsigned SYMBOL_INDEX_W = 10;

  // decoder and message
  localparam int unsigned GF_BITS = 6;
  localparam logic [6:0] GF_POLY = 7'b100_0011;
  localparam int unsigned LDPC_N = 162;
  localparam int unsigned LDPC_K = 81;
  localparam int unsigned LDPC_ROWS = 81;
  localparam int unsigned LDPC_ROW_WEIGHT = 4;
  localparam int unsigned LDPC_MAX_ITER = 32;
  localparam int unsigned ITER_W = 6;
  localparam int unsigned MESSAGE_BITS = 486;
  localparam int unsigned CRC_SPAN_BITS = 462;
  localparam logic [23:0] CRC24Q_POLY = 24'h86_4CFB;
  localparam int unsigned SOW_W = 20;
  localparam int unsigned SOW_LIMIT = 604_800;
  localparam int unsigned MSG_TYPE_W = 6;
  localparam int unsigned FRAME_SEQ_W = 16;

  // ring entries
  localparam int unsigned MSG_ENTRY_BEATS = 16;
  localparam int unsigned MEAS_ENTRY_BEATS = 8;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 4;

  // register space: addr[15:12] selects the region
  localparam int unsigned REG_ADDR_W = 12;
  typedef enum logic [3:0] {
    REGION_HOST  = 4'h0,
    REGION_TIME  = 4'h1,
    REGION_FE0   = 4'h2,
    REGION_FE1   = 4'h3,
    REGION_FE2   = 4'h4,
    REGION_SNAP  = 4'h5,
    REGION_ACQ   = 4'h6,
    REGION_CORR  = 4'h7,
    REGION_TRK   = 4'h8,
    REGION_FSYNC = 4'h9,
    REGION_LDPC  = 4'hA,
    REGION_MSG   = 4'hB
  } drn_region_e;
  localparam int unsigned NUM_REGIONS = 12;

  // internal register bus, one request in flight per region
  typedef struct packed {
    logic valid;
    logic write;
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0] wdata;
  } drn_reg_req_t;

  typedef struct packed {
    logic ready;
    logic error;
    logic [31:0] rdata;
  } drn_reg_rsp_t;

  // interrupt sources, one raw bit each in the host
  typedef enum int unsigned {
    IRQ_ACQ_DONE      = 0,
    IRQ_ACQ_HANDOVER  = 1,
    IRQ_CMD_DONE      = 2,
    IRQ_START_FAIL    = 3,
    IRQ_LOCK_LOST     = 4,
    IRQ_CHAN_RELEASED = 5,
    IRQ_SLIP          = 6,
    IRQ_FRAME_SYNC    = 7,
    IRQ_LDPC_DROP     = 8,
    IRQ_MSG_DROP      = 9,
    IRQ_MSG_RING      = 10,
    IRQ_MEAS_RING     = 11,
    IRQ_MSG_HALT      = 12,
    IRQ_MEAS_HALT     = 13,
    IRQ_EVENT         = 14,
    IRQ_PPS           = 15,
    IRQ_FE_BLANK_CAP  = 16,
    IRQ_FE_SAT        = 17
  } drn_irq_e;
  localparam int unsigned NUM_IRQ = 18;

  // sample path
  typedef struct packed {
    logic [3:0] i;
    logic [3:0] q;
    logic blank;
  } drn_sample_t;

  typedef struct packed {
    logic [1:0] i;
    logic [1:0] q;
  } drn_snap_sample_t;

  typedef struct packed {
    logic valid;
    logic [COUNT_W-1:0] count;
  } drn_tick_t;

  // capture control from drn_snap to the front ends
  typedef struct packed {
    logic start;
    logic [INPUT_W-1:0] input_sel;
    logic [31:0] nco_offset;
  } drn_cap_ctl_t;

  // code generator parameters
  typedef struct packed {
    logic [LFSR_W-1:0] taps1;
    logic [LFSR_W-1:0] taps2;
    logic [LFSR_W-1:0] init1;
    logic [LFSR_W-1:0] init2;
    logic [LFSR_W-1:0] out1;
    logic [LFSR_W-1:0] out2;
    logic [CHIP_W-1:0] trunc1;
    logic [CHIP_W-1:0] length;
  } drn_code_t;

  // acquisition
  localparam int unsigned PHASE_W = 15;
  localparam int unsigned CODE_FINE_W = 3;
  localparam int unsigned PASS_W = 7;

  typedef struct packed {
    logic [INPUT_W-1:0] input_sel;
    logic [PRN_W-1:0] prn;
    drn_code_t code;
    logic full;
    logic [PHASE_W-1:0] start_phase;
    logic [PASS_W-1:0] num_passes;
    logic [3:0] noncoh;
    logic [31:0] nco_offset;
    logic [15:0] alpha;
    logic [15:0] beta;
    logic verify;
    logic fresh;
    logic handover;
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic research;
  } drn_acq_req_t;

  // outcome of a handover record, also sent when a re-search ends without a satellite
  // so that drn_trk can count the attempt
  typedef enum logic [1:0] {
    HO_FOUND     = 2'd0,
    HO_NOT_FOUND = 2'd1,
    HO_REJECTED  = 2'd2,
    HO_ABORTED   = 2'd3
  } drn_ho_status_e;

  typedef struct packed {
    drn_ho_status_e status;
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [INPUT_W-1:0] input_sel;
    logic [PRN_W-1:0] prn;
    drn_code_t code;
    logic [PHASE_W-1:0] code_phase;
    logic signed [CODE_FINE_W-1:0] code_fine;
    logic signed [31:0] doppler;
    logic [COUNT_W-1:0] capture_count;
    logic [31:0] age;
    logic [31:0] peak;
    logic [31:0] second;
    logic [31:0] floor;
  } drn_handover_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [INPUT_W-1:0] input_sel;
    logic [PRN_W-1:0] prn;
    drn_code_t code;
    logic [PHASE_W-1:0] centre_phase;
    logic signed [31:0] doppler;
    logic [COUNT_W-1:0] phase_count;
  } drn_research_t;

  // snapshot requests from drn_acq
  typedef struct packed {
    logic [INPUT_W-1:0] input_sel;
    logic [PRN_W-1:0] prn;
    logic [3:0] noncoh;
    logic [31:0] nco_offset;
    logic fresh;
  } drn_cap_req_t;

  typedef struct packed {
    logic reused;
    logic [COUNT_W-1:0] start_count;
  } drn_cap_rsp_t;

  localparam int unsigned SNAP_ADDR_W = 18;

  typedef struct packed {
    logic [SNAP_ADDR_W-1:0] start;
    logic [SNAP_ADDR_W-1:0] length;
  } drn_replay_req_t;

  // channel commands and mailboxes
  typedef enum logic [1:0] {
    CMD_NONE   = 2'd0,
    CMD_START  = 2'd1,
    CMD_STOP   = 2'd2,
    CMD_UPDATE = 2'd3
  } drn_cmd_op_e;

  typedef struct packed {
    drn_cmd_op_e op;
    logic [CHANNEL_W-1:0] channel;
    logic [INPUT_W-1:0] input_sel;
    logic [PRN_W-1:0] prn;
    drn_code_t code;
    logic [31:0] carrier_word;
    logic [31:0] code_word;
    logic [COUNT_W-1:0] start_count;
    logic [31:0] code_fraction;
    logic [1:0] spacing;
  } drn_chan_cmd_t;

  typedef enum logic [2:0] {
    CMD_OK          = 3'd0,
    CMD_NOT_RUNNING = 3'd1,
    CMD_START_LATE  = 3'd2,
    CMD_STALE       = 3'd3,
    CMD_BAD_CHANNEL = 3'd4
  } drn_cmd_status_e;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    drn_cmd_status_e status;
    logic host;
  } drn_cmd_done_t;

  typedef enum logic [1:0] {
    MBOX_NONE   = 2'd0,
    MBOX_START  = 2'd1,
    MBOX_STOP   = 2'd2,
    MBOX_UPDATE = 2'd3
  } drn_mbox_op_e;

  localparam int unsigned CN0_W = 8;
  localparam int unsigned LOCK_W = 2;

  typedef struct packed {
    drn_mbox_op_e op;
    logic [CHANNEL_W-1:0] channel;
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
  } drn_mbox_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    drn_mbox_op_e op;
    logic late;
  } drn_mbox_ack_t;

  // correlator dumps
  localparam int unsigned ACC_W = 24;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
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
    logic [31:0] epoch;
    logic [COUNT_W-1:0] epoch_count;
    logic [CHIP_W-1:0] blanked;
  } drn_dump_t;

  // measurement epochs
  typedef struct packed {
    logic valid;
    logic [COUNT_W-1:0] count;
    logic signed [COUNT_W-1:0] offset;
  } drn_epoch_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic active;
    logic last;
    logic [COUNT_W-1:0] count;
    logic signed [COUNT_W-1:0] offset;
    logic [31:0] epoch;
    logic [CHIP_W-1:0] chip;
    logic [31:0] code_fraction;
    logic [31:0] carrier_cycles;
    logic [31:0] carrier_fraction;
    logic [31:0] carrier_word;
    logic [CN0_W-1:0] cn0;
    logic [LOCK_W-1:0] lock;
  } drn_meas_t;

  // tracking to frame sync
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic signed [ACC_W-1:0] prompt;
    logic [LOCK_W-1:0] lock;
    logic [COUNT_W-1:0] epoch_count;
  } drn_symbol_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [PRN_W-1:0] prn;
  } drn_chan_init_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
  } drn_slip_t;

  // frame sync to decoder
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [FRAME_SEQ_W-1:0] seq;
    logic [SYMBOL_INDEX_W-1:0] position;
    logic polarity;
    logic [STATUS_SYMBOLS-1:0] status;
    logic [COUNT_W-1:0] rx_count;
  } drn_job_t;

  // one GF(64) symbol of a codeword: six soft values
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [FRAME_SEQ_W-1:0] seq;
    logic [SYMBOL_INDEX_W-1:0] position;
    logic [7:0] symbol;
    logic last;
  } drn_cw_rd_req_t;

  typedef struct packed {
    logic [GF_BITS-1:0][SOFT_W-1:0] llr;
    logic intact;
  } drn_cw_rd_rsp_t;

  // decoder to messages
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [FRAME_SEQ_W-1:0] seq;
    logic polarity;
    logic [STATUS_SYMBOLS-1:0] status;
    logic [COUNT_W-1:0] rx_count;
    logic [ITER_W-1:0] iterations;
    logic converged;
    logic [MESSAGE_BITS-1:0] bits;
  } drn_frame_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic pass;
  } drn_frame_result_t;

  // message ring entry, beat 0 in the low 64 bits
  typedef struct packed {
    logic [7:0][63:0] payload;
    logic [4:0][63:0] reserved;
    logic [63:0] rx_count;
    logic [15:0] seq;
    logic [7:0] flags;
    logic [7:0] iterations;
    logic [31:0] sow;
    logic [15:0] status;
    logic [7:0] msg_type;
    logic [7:0] prn;
    logic [7:0] gen;
    logic [7:0] channel;
    logic [15:0] marker;
  } drn_msg_entry_t;

  localparam int unsigned MSG_FLAG_SOW_JUMP = 0;
  localparam int unsigned MSG_FLAG_POLARITY = 1;
  localparam logic [15:0] MSG_MARKER = 16'hB2B0;

  /* verilator lint_on UNUSEDPARAM */

endpackage
