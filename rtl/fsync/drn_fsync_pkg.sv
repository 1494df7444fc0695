package drn_fsync_pkg;

  import drn_pkg::*;

  localparam int unsigned WORD_SYMBOLS = 8;
  localparam int unsigned RING_WORDS = FRAME_SYMBOLS / WORD_SYMBOLS;
  localparam int unsigned WORD_W = 7;
  localparam int unsigned ROW_W = 6;
  localparam int unsigned NUM_CANDIDATES = 4;
  localparam int unsigned MISS_W = 4;
  localparam int unsigned EPOCH_LOW_W = 26;
  localparam int unsigned EPOCH_DELAY = 16;
  localparam int unsigned LAP_W = FRAME_SEQ_W;

  typedef logic [WORD_SYMBOLS-1:0][SOFT_W-1:0] ring_word_t;

  typedef struct packed {
    logic valid;
    logic polarity;
    logic [SYMBOL_INDEX_W-1:0] index;
    logic [STATUS_SYMBOLS-1:0] status;
    logic [EPOCH_LOW_W-1:0] epoch;
  } candidate_t;

  // per-channel state, one RAM word
  typedef struct packed {
    logic [SYMBOL_INDEX_W-1:0] index;
    logic [LAP_W-1:0] lap;
    logic [WORD_SYMBOLS-2:0][SOFT_W-1:0] staging;
    logic [SYNC_SYMBOLS-1:0] history;
    logic synced;
    logic polarity;
    logic [SYMBOL_INDEX_W-1:0] sync_index;
    logic [MISS_W-1:0] missed;
    logic [MISS_W-1:0] failed;
    logic excluded;
    logic [SYMBOL_INDEX_W-1:0] excluded_index;
    logic [STATUS_SYMBOLS-1:0] status;
    logic [EPOCH_LOW_W-1:0] epoch_start;
    logic [EPOCH_LOW_W-1:0] epoch_prev;
    candidate_t [NUM_CANDIDATES-1:0] candidates;
  } chan_state_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic signed [SOFT_W-1:0] value;
    logic [COUNT_W-1:0] epoch;
  } soft_symbol_t;

  // ring writes and jobs share one queue so a job never overtakes its last word
  typedef struct packed {
    logic write;
    logic [CHANNEL_W-1:0] channel;
    logic [WORD_W-1:0] word;
    ring_word_t data;
    logic job_valid;
    drn_job_t job;
  } ring_entry_t;

  typedef struct packed {
    logic started;
    logic synced;
    logic polarity;
    logic excluded;
    logic [2:0] candidates;
    logic [MISS_W-1:0] missed;
    logic [MISS_W-1:0] failed;
    logic [SYMBOL_INDEX_W-1:0] position;
  } chan_view_t;

endpackage
