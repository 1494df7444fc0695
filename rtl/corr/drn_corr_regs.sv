module drn_corr_regs
  import drn_pkg::*;
  import drn_corr_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    localparam int unsigned NUM_ENGINES = Cfg.num_engines,
    localparam int unsigned SLOTS = SLOTS_PER_ENGINE,
    localparam int unsigned ENGINE_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  drn_reg_req_t                                  reg_req,
    output drn_reg_rsp_t                                  reg_rsp,
    input  drn_corr_status_t [NUM_ENGINES-1:0][SLOTS-1:0] status,
    input  logic             [NUM_ENGINES-1:0][SLOTS-1:0] mbox_empty,
    input  logic             [NUM_ENGINES-1:0]            evt_late,
    input  logic             [NUM_ENGINES-1:0]            evt_discard,
    input  logic                                          evt_bad_channel,
    input  logic             [NUM_ENGINES-1:0]            evt_dump_drop,
    input  logic             [    CHANNEL_W:0]            meas_drop
);

  localparam logic [31:0] ID_VALUE = 32'hD7A0_0000 | 32'(REGION_CORR);
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [REG_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] ADDR_CONFIG = 12'h008;
  localparam logic [REG_ADDR_W-1:0] ADDR_DISCARD = 12'h010;
  localparam logic [REG_ADDR_W-1:0] ADDR_LATE = 12'h014;
  localparam logic [REG_ADDR_W-1:0] ADDR_DUMP_DROP = 12'h018;
  localparam logic [REG_ADDR_W-1:0] ADDR_MEAS_DROP = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CHANNELS = 12'h100;
  localparam logic [REG_ADDR_W-1:0] ADDR_CHANNELS_END = ADDR_CHANNELS + REG_ADDR_W'(8 * Cfg.num_channels);
  localparam int unsigned NUM_COUNTERS = 4;

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_DECODE,
    ACCESS_READ,
    ACCESS_RESPOND
  } access_state_e;

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_CONSTANT,
    TARGET_COUNTER,
    TARGET_STATUS,
    TARGET_EPOCH
  } target_e;

  access_state_e access_state;
  target_e target;
  logic write_q;
  logic [31:0] constant_q;
  logic [1:0] counter_q;
  logic [ENGINE_W-1:0] engine_q;
  logic [SLOT_W-1:0] slot_q;
  logic [31:0] rdata_q;
  logic error_q;
  logic [NUM_COUNTERS-1:0][31:0] counter;
  logic [NUM_COUNTERS-1:0] counter_clear;

  // address decode
  target_e decode_target;
  logic [31:0] decode_constant;
  logic [CHANNEL_W:0] decode_channel;
  logic [ENGINE_W-1:0] decode_engine;
  logic [SLOT_W-1:0] decode_slot;

  always_comb begin
    decode_target = TARGET_NONE;
    decode_constant = '0;
    decode_channel = (CHANNEL_W + 1)'((reg_req.addr - ADDR_CHANNELS) >> 3);
    decode_engine = '0;
    decode_slot = '0;
    for (int unsigned engine = 0; engine < NUM_ENGINES; engine++) begin
      if (decode_channel >= (CHANNEL_W + 1)'(engine * SLOTS)) begin
        decode_engine = ENGINE_W'(engine);
        decode_slot   = SLOT_W'(decode_channel - (CHANNEL_W + 1)'(engine * SLOTS));
      end
    end

    case (reg_req.addr)
      ADDR_ID: begin
        decode_target   = TARGET_CONSTANT;
        decode_constant = ID_VALUE;
      end
      ADDR_VERSION: begin
        decode_target   = TARGET_CONSTANT;
        decode_constant = VERSION_VALUE;
      end
      ADDR_CONFIG: begin
        decode_target   = TARGET_CONSTANT;
        decode_constant = {18'd0, 2'(Cfg.num_inputs), 4'(NUM_ENGINES), 8'(Cfg.num_channels)};
      end
      ADDR_DISCARD, ADDR_LATE, ADDR_DUMP_DROP, ADDR_MEAS_DROP: begin
        decode_target = TARGET_COUNTER;
      end
      default: begin
        // decode_channel wraps at 0x900, so the channel range is checked on the full address
        if (reg_req.addr >= ADDR_CHANNELS && reg_req.addr < ADDR_CHANNELS_END &&
            reg_req.addr[1:0] == 2'b00) begin
          decode_target = reg_req.addr[2] ? TARGET_EPOCH : TARGET_STATUS;
        end
      end
    endcase
  end

  // decode, read, answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_state <= ACCESS_IDLE;
    end else begin
      case (access_state)
        ACCESS_IDLE: begin
          if (reg_req.valid) begin
            access_state <= ACCESS_DECODE;
          end
        end
        ACCESS_DECODE: access_state <= ACCESS_READ;
        ACCESS_READ: access_state <= ACCESS_RESPOND;
        default: access_state <= ACCESS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (access_state == ACCESS_IDLE) begin
      target <= decode_target;
      write_q <= reg_req.write;
      constant_q <= decode_constant;
      counter_q <= reg_req.addr[3:2];
      engine_q <= decode_engine;
      slot_q <= decode_slot;
    end
    if (access_state == ACCESS_READ) begin
      rdata_q <= '0;
      error_q <= 1'b0;
      case (target)
        TARGET_CONSTANT: begin
          rdata_q <= constant_q;
          error_q <= write_q;
        end
        TARGET_COUNTER: begin
          rdata_q <= write_q ? '0 : counter[counter_q];
        end
        TARGET_STATUS: begin
          rdata_q <= {
            15'd0,
            !mbox_empty[engine_q][slot_q],
            status[engine_q][slot_q].gen,
            6'd0,
            status[engine_q][slot_q].state
          };
          error_q <= write_q;
        end
        TARGET_EPOCH: begin
          rdata_q <= status[engine_q][slot_q].epoch;
          error_q <= write_q;
        end
        default: error_q <= 1'b1;
      endcase
    end
  end

  assign reg_rsp.ready = access_state == ACCESS_RESPOND;
  assign reg_rsp.error = error_q;
  assign reg_rsp.rdata = rdata_q;

  // counters, cleared by a write
  logic [NUM_COUNTERS-1:0][CHANNEL_W:0] increment;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment <= '0;
    end else begin
      increment[0] <= (CHANNEL_W + 1)'($countones(evt_discard)) + (CHANNEL_W + 1)'(evt_bad_channel);
      increment[1] <= (CHANNEL_W + 1)'($countones(evt_late));
      increment[2] <= (CHANNEL_W + 1)'($countones(evt_dump_drop));
      increment[3] <= (CHANNEL_W + 1)'(meas_drop);
    end
  end

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    assign counter_clear[index] = access_state == ACCESS_READ && target == TARGET_COUNTER &&
        write_q && counter_q == 2'(index);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter[index] <= '0;
      end else if (counter_clear[index]) begin
        counter[index] <= '0;
      end else begin
        counter[index] <= counter[index] + 32'(increment[index]);
      end
    end
  end

`ifndef SYNTHESIS
  a_ready_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |-> reg_req.valid)
  else $error("drn_corr_regs: answer without a pending request");
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req.valid && !reg_rsp.ready |=> reg_req.valid && $stable(
      reg_req
  ))
  else $error("drn_corr_regs: request changed before its answer");
  a_channel_decode_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req.valid && decode_target inside {TARGET_STATUS, TARGET_EPOCH} |->
      reg_req.addr[REG_ADDR_W-1:3] == (REG_ADDR_W - 3)'(
      (ADDR_CHANNELS >> 3) + REG_ADDR_W'(decode_engine) * REG_ADDR_W'(SLOTS) + REG_ADDR_W'(decode_slot)
  ))
  else $error("drn_corr_regs: channel register decoded to another channel");
`endif

endmodule
