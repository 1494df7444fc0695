package drn_host_pkg;

  import drn_pkg::*;

  localparam int unsigned RING_INDEX_W = 16;
  localparam int unsigned RING_LOG2_W = 4;
  localparam int unsigned RING_COUNTER_W = 32;
  localparam int unsigned RING_BASE_W = 64;
  localparam int unsigned RING_OUTSTANDING_W = 3;
  localparam int unsigned RING_QUEUED_W = 3;
  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned NUM_RINGS = 2;
  localparam int unsigned RING_MSG = 0;
  localparam int unsigned RING_MEAS = 1;

  localparam int unsigned MSG_ENTRY_SHIFT = 7;
  localparam int unsigned MEAS_ENTRY_SHIFT = 6;
  localparam int unsigned MSG_FIFO_DEPTH = 4;
  localparam int unsigned MEAS_FIFO_DEPTH = 4;

  localparam logic [15:0] MEAS_MARKER = 16'hB2B1;

  // software view of one ring
  typedef struct packed {
    logic enable;
    logic reset_request;
    logic resume_request;
    logic [RING_BASE_W-1:0] base;
    logic [RING_LOG2_W-1:0] size_log2;
    logic [RING_INDEX_W-1:0] watermark;
    logic read_write;
    logic [RING_INDEX_W-1:0] read_value;
  } drn_ring_cfg_t;

  typedef struct packed {
    logic running;
    logic halted;
    logic idle;
    logic reset_pending;
    logic draining;
    logic full;
    logic [RING_OUTSTANDING_W-1:0] outstanding;
    logic [RING_QUEUED_W-1:0] queued;
    logic [RING_INDEX_W-1:0] issue_index;
    logic [RING_INDEX_W-1:0] write_index;
    logic [RING_INDEX_W-1:0] read_index;
    logic [RING_COUNTER_W-1:0] offered;
    logic [RING_COUNTER_W-1:0] published;
    logic [RING_COUNTER_W-1:0] dropped;
    logic [RING_COUNTER_W-1:0] drop_full;
    logic [RING_COUNTER_W-1:0] drop_off;
    logic [RING_COUNTER_W-1:0] drop_fifo;
    logic [RING_COUNTER_W-1:0] drop_bus;
    logic [RING_COUNTER_W-1:0] drop_overrun;
    logic advance_event;
    logic halt_event;
  } drn_ring_status_t;

  // measurement ring entry, beat 0 in the low 64 bits
  typedef struct packed {
    logic [1:0][63:0] reserved;
    logic [31:0] spare;
    logic [31:0] carrier_word;
    logic [31:0] carrier_cycles;
    logic [31:0] carrier_fraction;
    logic [31:0] code_fraction;
    logic [31:0] epoch;
    logic [63:0] offset;
    logic [63:0] count;
    logic [15-CHIP_W:0] pad_chip;
    logic [CHIP_W-1:0] chip;
    logic [7-LOCK_W:0] pad_lock;
    logic [LOCK_W-1:0] lock;
    logic [CN0_W-1:0] cn0;
    logic [7:0] gen;
    logic [7:0] channel;
    logic [15:0] marker;
  } drn_meas_entry_t;

endpackage
