module drn_msg
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic init_valid,
    input drn_chan_init_t init,
    input logic frame_valid,
    output logic frame_ready,
    input drn_frame_t frame,
    output logic entry_valid,
    input logic entry_ready,
    output drn_msg_entry_t entry,
    output logic result_valid,
    output drn_frame_result_t result,
    input drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_drop
);

  localparam int unsigned NUM_CHANNELS = Cfg.num_channels;
  localparam int unsigned CHANNEL_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned CHUNK_BITS = 54;
  localparam int unsigned NUM_CHUNKS = MESSAGE_BITS / CHUNK_BITS;
  localparam int unsigned CHUNK_INDEX_W = $clog2(NUM_CHUNKS);
  localparam int unsigned CRC_W = 24;
  localparam int unsigned CRC_IN_W = CRC_W + CHUNK_BITS;
  localparam int unsigned PAYLOAD_BITS = 512;
  localparam int unsigned SUM_W = SOW_W + 1;
  localparam int unsigned NUM_TYPES = 1 << MSG_TYPE_W;

  // register map
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_MASK_LOW = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_MASK_HIGH = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_RELEASE_COUNT = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_LAST_COUNT = 12'h028;
  localparam logic [31:0] ID_VALUE = 32'hD7A0_0000 | 32'(REGION_MSG);
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  typedef enum int unsigned {
    CNT_RELEASE,
    CNT_STALE,
    CNT_NO_CONVERGENCE,
    CNT_CRC,
    CNT_SOW_RANGE,
    CNT_MASKED,
    CNT_SOW_JUMP,
    NUM_COUNTERS
  } counter_e;

  typedef enum logic [1:0] {
    IDLE,
    CHECK,
    DECIDE
  } phase_e;

  typedef struct packed {
    logic [SOW_W-1:0] sow;
    logic [FRAME_SEQ_W-1:0] seq;
  } sow_ref_t;

  // bit-serial CRC-24Q over one chunk, first bit in the MSB
  function automatic logic [CRC_W-1:0] crc_chunk(input logic [CRC_W-1:0] crc,
                                                 input logic [CHUNK_BITS-1:0] chunk);
    logic [CRC_W-1:0] value;
    value = crc;
    for (int i = CHUNK_BITS - 1; i >= 0; i--) begin
      value = {value[CRC_W-2:0], 1'b0} ^ ({CRC_W{value[CRC_W-1] ^ chunk[i]}} & CRC24Q_POLY);
    end
    return value;
  endfunction

  // each output bit is an XOR over a constant mask, because the unrolled serial form
  // synthesizes to a chain too deep for one cycle
  function automatic logic [CRC_W-1:0][CRC_IN_W-1:0] crc_matrix();
    logic [CRC_W-1:0][CRC_IN_W-1:0] matrix;
    logic [CRC_IN_W-1:0] unit;
    logic [CRC_W-1:0] column;
    for (int k = 0; k < CRC_IN_W; k++) begin
      unit = '0;
      unit[k] = 1'b1;
      column = crc_chunk(unit[CRC_W-1:0], unit[CRC_IN_W-1:CRC_W]);
      for (int j = 0; j < CRC_W; j++) begin
        matrix[j][k] = column[j];
      end
    end
    return matrix;
  endfunction

  localparam logic [CRC_W-1:0][CRC_IN_W-1:0] CRC_MATRIX = crc_matrix();

  function automatic logic [CRC_W-1:0] crc_step(input logic [CRC_W-1:0] crc,
                                                input logic [CHUNK_BITS-1:0] chunk);
    logic [CRC_W-1:0] value;
    for (int j = 0; j < CRC_W; j++) begin
      value[j] = ^({chunk, crc} & CRC_MATRIX[j]);
    end
    return value;
  endfunction

  logic [NUM_TYPES-1:0] type_enable;

  // per-channel generation, PRN and SOW reference
  logic [NUM_CHANNELS-1:0] started;
  logic [NUM_CHANNELS-1:0] ref_valid;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] generation;
  logic [NUM_CHANNELS-1:0][PRN_W-1:0] prn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= '0;
    end else if (init_valid) begin
      started[CHANNEL_INDEX_W'(init.channel)] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (init_valid) begin
      generation[CHANNEL_INDEX_W'(init.channel)] <= init.gen;
      prn[CHANNEL_INDEX_W'(init.channel)] <= init.prn;
    end
  end

  // frame under check
  phase_e phase;
  drn_frame_t held;
  logic [CHUNK_INDEX_W-1:0] chunk_index;
  logic [CRC_W-1:0] crc;
  logic accept;

  // no frame is taken during reset or in the cycle it is released
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign frame_ready = running && phase == IDLE;
  assign accept = frame_valid && frame_ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      held <= frame;
    end
  end

  sow_ref_t ref_rdata;
  sow_ref_t ref_held;
  logic ref_we;
  logic ref_loaded;
  logic [SUM_W-1:0] ref_sum;
  logic [SOW_W-1:0] expected_sow;
  logic [FRAME_SEQ_W-1:0] elapsed;

  drn_ram_1r1w #(
      .T    (sow_ref_t),
      .DEPTH(NUM_CHANNELS)
  ) u_ref (
      .clk  (clk),
      .we   (ref_we),
      .waddr(CHANNEL_INDEX_W'(held.channel)),
      .wdata({held.bits[MESSAGE_BITS-MSG_TYPE_W-1-:SOW_W], held.seq}),
      .re   (accept),
      .raddr(CHANNEL_INDEX_W'(frame.channel)),
      .rdata(ref_rdata)
  );

  // expected SOW, ready long before the CRC
  assign elapsed = held.seq - ref_held.seq;

  always_ff @(posedge clk) begin
    if (ref_loaded) begin
      ref_held <= ref_rdata;
    end
    ref_sum <= SUM_W'(ref_held.sow) + SUM_W'(elapsed);
    expected_sow <= (ref_sum >= SUM_W'(SOW_LIMIT)) ? SOW_W'(ref_sum - SUM_W'(SOW_LIMIT)) :
        SOW_W'(ref_sum);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= IDLE;
      chunk_index <= '0;
      crc <= '0;
      ref_loaded <= 1'b0;
    end else begin
      ref_loaded <= accept;
      unique case (phase)
        IDLE: begin
          if (accept) begin
            phase <= CHECK;
            chunk_index <= '0;
            crc <= '0;
          end
        end
        CHECK: begin
          crc <= crc_step(crc, held.bits[MESSAGE_BITS-1-CHUNK_BITS*chunk_index-:CHUNK_BITS]);
          chunk_index <= chunk_index + 1'b1;
          if (chunk_index == CHUNK_INDEX_W'(NUM_CHUNKS - 1)) begin
            phase <= DECIDE;
          end
        end
        DECIDE: begin
          if (!entry_valid || entry_ready) begin
            phase <= IDLE;
          end
        end
        default: begin
          phase <= IDLE;
        end
      endcase
    end
  end

  // decision
  logic decide;
  logic [MSG_TYPE_W-1:0] msg_type;
  logic [SOW_W-1:0] sow;
  logic current;
  logic crc_ok;
  logic sow_in_range;
  logic checked;
  logic jump;
  logic release_entry;
  logic [NUM_COUNTERS-1:0] count_event;

  assign decide = phase == DECIDE && (!entry_valid || entry_ready);
  assign msg_type = held.bits[MESSAGE_BITS-1-:MSG_TYPE_W];
  assign sow = held.bits[MESSAGE_BITS-MSG_TYPE_W-1-:SOW_W];
  assign current = started[CHANNEL_INDEX_W'(held.channel)]
      && generation[CHANNEL_INDEX_W'(held.channel)] == held.gen;
  assign crc_ok = crc == '0;
  assign sow_in_range = sow < SOW_W'(SOW_LIMIT);
  assign checked = current && held.converged && crc_ok && sow_in_range;
  assign jump = ref_valid[CHANNEL_INDEX_W'(held.channel)] && sow != expected_sow;
  assign release_entry = checked && type_enable[msg_type];
  assign ref_we = decide && checked;

  always_comb begin
    count_event = '0;
    if (decide) begin
      if (!current) begin
        count_event[CNT_STALE] = 1'b1;
      end else if (!held.converged) begin
        count_event[CNT_NO_CONVERGENCE] = 1'b1;
      end else if (!crc_ok) begin
        count_event[CNT_CRC] = 1'b1;
      end else if (!sow_in_range) begin
        count_event[CNT_SOW_RANGE] = 1'b1;
      end else if (!type_enable[msg_type]) begin
        count_event[CNT_MASKED] = 1'b1;
      end else begin
        count_event[CNT_RELEASE] = 1'b1;
      end
      count_event[CNT_SOW_JUMP] = checked && jump;
    end
  end

  // a start in the decision cycle clears the reference after the update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid <= '0;
    end else begin
      if (ref_we) begin
        ref_valid[CHANNEL_INDEX_W'(held.channel)] <= 1'b1;
      end
      if (init_valid) begin
        ref_valid[CHANNEL_INDEX_W'(init.channel)] <= 1'b0;
      end
    end
  end

  // outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
      result_valid <= 1'b0;
      evt_drop <= 1'b0;
    end else begin
      if (decide && release_entry) begin
        entry_valid <= 1'b1;
      end else if (entry_ready) begin
        entry_valid <= 1'b0;
      end
      result_valid <= decide;
      evt_drop <= count_event[CNT_NO_CONVERGENCE] || count_event[CNT_CRC]
          || count_event[CNT_SOW_RANGE];
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      result.channel <= held.channel;
      result.gen <= held.gen;
      result.pass <= held.converged && crc_ok;
    end
    if (decide && release_entry) begin
      entry <= '0;
      entry.payload <= {held.bits, (PAYLOAD_BITS - MESSAGE_BITS)'(0)};
      entry.rx_count <= held.rx_count;
      entry.seq <= held.seq;
      entry.flags[MSG_FLAG_SOW_JUMP] <= jump;
      entry.flags[MSG_FLAG_POLARITY] <= held.polarity;
      entry.iterations <= 8'(held.iterations);
      entry.sow <= 32'(sow);
      entry.status <= 16'(held.status);
      entry.msg_type <= 8'(msg_type);
      entry.prn <= 8'(prn[CHANNEL_INDEX_W'(held.channel)]);
      entry.gen <= held.gen;
      entry.channel <= 8'(held.channel);
      entry.marker <= MSG_MARKER;
    end
  end

  // registers
  logic [NUM_COUNTERS-1:0][31:0] counters;
  logic [NUM_COUNTERS-1:0] counter_clear;
  logic [2:0] counter_index;
  logic is_counter;
  logic [31:0] reg_rdata;
  logic reg_error;
  logic reg_start;
  logic reg_busy;

  assign reg_start = reg_req.valid && !reg_busy;
  assign counter_index = 3'((reg_req.addr - REG_RELEASE_COUNT) >> 2);
  assign is_counter = reg_req.addr >= REG_RELEASE_COUNT && reg_req.addr <= REG_LAST_COUNT
      && reg_req.addr[1:0] == 2'b00;

  always_comb begin
    reg_rdata = '0;
    reg_error = 1'b0;
    counter_clear = '0;
    if (is_counter) begin
      reg_rdata = counters[counter_index];
      counter_clear[counter_index] = reg_start && reg_req.write;
    end else begin
      unique case (reg_req.addr)
        REG_ID: begin
          reg_rdata = ID_VALUE;
          reg_error = reg_req.write;
        end
        REG_VERSION: begin
          reg_rdata = VERSION_VALUE;
          reg_error = reg_req.write;
        end
        REG_MASK_LOW: begin
          reg_rdata = type_enable[31:0];
        end
        REG_MASK_HIGH: begin
          reg_rdata = type_enable[63:32];
        end
        default: begin
          reg_error = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      type_enable <= '1;
      reg_busy <= 1'b0;
      reg_rsp <= '0;
    end else begin
      reg_rsp <= '0;
      if (reg_rsp.ready) begin
        reg_busy <= 1'b0;
      end
      if (reg_start) begin
        reg_busy <= 1'b1;
        reg_rsp.ready <= 1'b1;
        reg_rsp.error <= reg_error;
        reg_rsp.rdata <= reg_error ? '0 : reg_rdata;
        if (reg_req.write && reg_req.addr == REG_MASK_LOW) begin
          type_enable[31:0] <= reg_req.wdata;
        end
        if (reg_req.write && reg_req.addr == REG_MASK_HIGH) begin
          type_enable[63:32] <= reg_req.wdata;
        end
      end
    end
  end

  // a clear wins over an event in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
        if (counter_clear[k]) begin
          counters[k] <= '0;
        end else if (count_event[k]) begin
          counters[k] <= counters[k] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // independent check by long division of the whole payload, parity and zero fill included
  function automatic logic [CRC_W-1:0] crc_payload(input logic [PAYLOAD_BITS-1:0] bits);
    logic [CRC_W-1:0] value;
    value = '0;
    for (int i = PAYLOAD_BITS - 1; i >= 0; i--) begin
      value = {value[CRC_W-2:0], bits[i]} ^ (value[CRC_W-1] ? CRC24Q_POLY : '0);
    end
    return value;
  endfunction

  logic [PAYLOAD_BITS-1:0] entry_payload;
  assign entry_payload = entry.payload;

  a_entry_crc :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> crc_payload(
      entry_payload
  ) == '0)
  else $error("drn_msg: entry released without a passing CRC");
  a_entry_marker :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> entry.marker == MSG_MARKER)
  else $error("drn_msg: entry without marker");
  a_entry_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && !entry_ready |=> entry_valid && $stable(
      entry
  ))
  else $error("drn_msg: entry changed while stalled");
  a_frame_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !frame_ready)
  else $error("drn_msg: frame accepted while busy");
  a_one_reason :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      count_event[CNT_MASKED:CNT_RELEASE]
  ))
  else $error("drn_msg: frame counted twice");
  a_rsp_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |-> reg_req.valid && reg_busy)
  else $error("drn_msg: register answer without a request");
  a_rsp_single :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |=> !reg_rsp.ready)
  else $error("drn_msg: register answer longer than one cycle");
`endif

endmodule
