module drn_host_regs
  import drn_pkg::*;
  import drn_host_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  drn_reg_req_t                     req,
    output drn_reg_rsp_t                     rsp,
    output logic                             cmd_valid,
    input  logic                             cmd_ready,
    output drn_chan_cmd_t                    cmd,
    input  logic                             cmd_done_valid,
    input  drn_cmd_done_t                    cmd_done,
    input  logic             [  NUM_IRQ-1:0] irq_src,
    output logic                             irq,
    input  logic                             bus_timeout,
    output drn_ring_cfg_t    [NUM_RINGS-1:0] ring_cfg,
    input  drn_ring_status_t [NUM_RINGS-1:0] ring_status
);

  localparam logic [31:0] ID_VALUE = 32'hD7A0_0000 | 32'(REGION_HOST);
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned ADDR_W = Cfg.axi_addr_width;
  localparam int unsigned BASE_HI_W = ADDR_W - 32;

  // register offsets
  localparam logic [REG_ADDR_W-1:0] OFS_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] OFS_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] OFS_HW_CONFIG = 12'h008;
  localparam logic [REG_ADDR_W-1:0] OFS_BUS_TIMEOUTS = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] OFS_IRQ_RAW = 12'h010;
  localparam logic [REG_ADDR_W-1:0] OFS_IRQ_ENABLE = 12'h014;
  localparam logic [REG_ADDR_W-1:0] OFS_IRQ_STATUS = 12'h018;
  localparam logic [REG_ADDR_W-1:0] OFS_CMD = 12'h020;
  localparam logic [REG_ADDR_W-1:0] OFS_CMD_STATUS = 12'h024;
  localparam logic [REG_ADDR_W-1:0] OFS_STG_SELECT = 12'h030;
  localparam logic [REG_ADDR_W-1:0] OFS_STG_TAPS = 12'h034;
  localparam logic [REG_ADDR_W-1:0] OFS_STG_INIT = 12'h038;
  localparam logic [REG_ADDR_W-1:0] OFS_STG_OUT = 12'h03C;
  localparam logic [REG_ADDR_W-1:0] OFS_STG_LENGTH = 12'h040;
  localparam logic [REG_ADDR_W-1:0] OFS_STG_CARRIER = 12'h044;
  localparam logic [REG_ADDR_W-1:0] OFS_STG_CODE = 12'h048;
  localparam logic [REG_ADDR_W-1:0] OFS_STG_FRACTION = 12'h04C;
  localparam logic [REG_ADDR_W-1:0] OFS_STG_START_LO = 12'h050;
  localparam logic [REG_ADDR_W-1:0] OFS_STG_START_HI = 12'h054;

  // ring blocks, message at 0x100 and measurement at 0x200
  localparam logic [7:0] RING_CTRL = 8'h00;
  localparam logic [7:0] RING_STATUS = 8'h04;
  localparam logic [7:0] RING_BASE_LO = 8'h08;
  localparam logic [7:0] RING_BASE_HI = 8'h0C;
  localparam logic [7:0] RING_SIZE = 8'h10;
  localparam logic [7:0] RING_WMARK = 8'h14;
  localparam logic [7:0] RING_ISSUE = 8'h18;
  localparam logic [7:0] RING_WRITE = 8'h1C;
  localparam logic [7:0] RING_READ = 8'h20;
  localparam logic [7:0] RING_OFFERED = 8'h24;
  localparam logic [7:0] RING_PUBLISHED = 8'h28;
  localparam logic [7:0] RING_DROPPED = 8'h2C;
  localparam logic [7:0] RING_DROP_FULL = 8'h30;
  localparam logic [7:0] RING_DROP_OFF = 8'h34;
  localparam logic [7:0] RING_DROP_FIFO = 8'h38;
  localparam logic [7:0] RING_DROP_BUS = 8'h3C;
  localparam logic [7:0] RING_DROP_OVERRUN = 8'h40;

  localparam int unsigned RING_SHIFT[NUM_RINGS] = '{MSG_ENTRY_SHIFT, MEAS_ENTRY_SHIFT};

  logic access;
  logic is_write;
  logic ready_q;
  logic error_q;
  logic [31:0] rdata_q;
  logic [31:0] rdata;
  logic error;
  logic [31:0] wdata;
  logic [REG_ADDR_W-1:0] addr;
  logic [3:0] block;
  logic [7:0] offset;
  logic ring_hit;
  logic ring_sel;

  // staging and command
  logic [INPUT_W-1:0] stg_input;
  logic [PRN_W-1:0] stg_prn;
  logic [1:0] stg_spacing;
  drn_code_t stg_code;
  logic [31:0] stg_carrier;
  logic [31:0] stg_code_word;
  logic [31:0] stg_fraction;
  logic [COUNT_W-1:0] stg_start;
  logic busy;
  logic done_seen;
  drn_cmd_op_e last_op;
  logic [CHANNEL_W-1:0] last_channel;
  drn_cmd_status_e done_status;
  logic [CHANNEL_W-1:0] done_channel;
  logic host_done;
  logic cmd_write;
  logic cmd_refused;
  drn_cmd_op_e write_op;

  // interrupts
  logic [NUM_IRQ-1:0] irq_raw;
  logic [NUM_IRQ-1:0] irq_enable;
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;

  logic [31:0] bus_timeouts;

  // ring software state
  logic [NUM_RINGS-1:0] ring_enable;
  logic [NUM_RINGS-1:0][RING_BASE_W-1:0] ring_base;
  logic [NUM_RINGS-1:0][RING_LOG2_W-1:0] ring_log2;
  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_wmark;
  logic [NUM_RINGS-1:0] ring_reset;
  logic [NUM_RINGS-1:0] ring_resume;
  logic [NUM_RINGS-1:0] ring_read_write;
  logic [RING_INDEX_W-1:0] ring_read_value;

  assign access = req.valid && !ready_q;
  assign is_write = access && req.write;
  assign wdata = req.wdata;
  assign addr = req.addr;
  assign block = addr[11:8];
  assign offset = addr[7:0];
  assign ring_hit = (block == 4'h1) || (block == 4'h2);
  assign ring_sel = block == 4'h2;

  assign host_done = cmd_done_valid && cmd_done.host;
  assign write_op = drn_cmd_op_e'(wdata[1:0]);
  assign cmd_write = is_write && addr == OFS_CMD;
  assign cmd_refused = busy || write_op == CMD_NONE;

  // read mux and refusals
  always_comb begin
    rdata = '0;
    error = 1'b0;
    if (ring_hit) begin
      unique case (offset)
        RING_CTRL:
        rdata = {29'b0, 1'b0, ring_status[ring_sel].reset_pending, ring_enable[ring_sel]};
        RING_STATUS: begin
          rdata = {
            17'b0,
            ring_status[ring_sel].queued,
            1'b0,
            ring_status[ring_sel].outstanding,
            2'b0,
            ring_status[ring_sel].full,
            ring_status[ring_sel].draining,
            ring_status[ring_sel].reset_pending,
            ring_status[ring_sel].idle,
            ring_status[ring_sel].halted,
            ring_status[ring_sel].running
          };
          error = req.write;
        end
        RING_BASE_LO: begin
          rdata = ring_base[ring_sel][31:0];
          error = req.write && ring_enable[ring_sel];
        end
        RING_BASE_HI: begin
          rdata = ring_base[ring_sel][63:32];
          error = req.write && ring_enable[ring_sel];
        end
        RING_SIZE: begin
          rdata = 32'(ring_log2[ring_sel]);
          error = req.write && ring_enable[ring_sel];
        end
        RING_WMARK: rdata = 32'(ring_wmark[ring_sel]);
        RING_ISSUE: begin
          rdata = 32'(ring_status[ring_sel].issue_index);
          error = req.write;
        end
        RING_WRITE: begin
          rdata = 32'(ring_status[ring_sel].write_index);
          error = req.write;
        end
        RING_READ: rdata = 32'(ring_status[ring_sel].read_index);
        RING_OFFERED: begin
          rdata = ring_status[ring_sel].offered;
          error = req.write;
        end
        RING_PUBLISHED: begin
          rdata = ring_status[ring_sel].published;
          error = req.write;
        end
        RING_DROPPED: begin
          rdata = ring_status[ring_sel].dropped;
          error = req.write;
        end
        RING_DROP_FULL: begin
          rdata = ring_status[ring_sel].drop_full;
          error = req.write;
        end
        RING_DROP_OFF: begin
          rdata = ring_status[ring_sel].drop_off;
          error = req.write;
        end
        RING_DROP_FIFO: begin
          rdata = ring_status[ring_sel].drop_fifo;
          error = req.write;
        end
        RING_DROP_BUS: begin
          rdata = ring_status[ring_sel].drop_bus;
          error = req.write;
        end
        RING_DROP_OVERRUN: begin
          rdata = ring_status[ring_sel].drop_overrun;
          error = req.write;
        end
        default: error = 1'b1;
      endcase
    end else begin
      unique case (addr)
        OFS_ID: begin
          rdata = ID_VALUE;
          error = req.write;
        end
        OFS_VERSION: begin
          rdata = VERSION_VALUE;
          error = req.write;
        end
        OFS_HW_CONFIG: begin
          rdata = {16'(Cfg.num_engines), 8'(Cfg.num_inputs), 8'(Cfg.num_channels)};
          error = req.write;
        end
        OFS_BUS_TIMEOUTS: begin
          rdata = bus_timeouts;
          error = req.write;
        end
        OFS_IRQ_RAW: rdata = 32'(irq_raw);
        OFS_IRQ_ENABLE: rdata = 32'(irq_enable);
        OFS_IRQ_STATUS: begin
          rdata = 32'(irq_raw & irq_enable);
          error = req.write;
        end
        OFS_CMD: begin
          rdata = {17'b0, last_channel, 6'b0, last_op};
          error = req.write && cmd_refused;
        end
        OFS_CMD_STATUS: begin
          rdata = {17'b0, done_channel, 1'b0, done_status, 2'b0, done_seen, busy};
          error = req.write;
        end
        OFS_STG_SELECT: rdata = {14'b0, stg_spacing, 2'b0, stg_prn, 6'b0, stg_input};
        OFS_STG_TAPS: rdata = {2'b0, stg_code.taps2, 2'b0, stg_code.taps1};
        OFS_STG_INIT: rdata = {2'b0, stg_code.init2, 2'b0, stg_code.init1};
        OFS_STG_OUT: rdata = {2'b0, stg_code.out2, 2'b0, stg_code.out1};
        OFS_STG_LENGTH: rdata = {2'b0, stg_code.length, 2'b0, stg_code.trunc1};
        OFS_STG_CARRIER: rdata = stg_carrier;
        OFS_STG_CODE: rdata = stg_code_word;
        OFS_STG_FRACTION: rdata = stg_fraction;
        OFS_STG_START_LO: rdata = stg_start[31:0];
        OFS_STG_START_HI: rdata = stg_start[63:32];
        default: error = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= access;
      error_q <= access && error;
      rdata_q <= (access && !req.write) ? rdata : '0;
    end
  end

  assign rsp = '{ready: ready_q, error: error_q, rdata: rdata_q};

  // staging registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_input <= '0;
      stg_prn <= '0;
      stg_spacing <= '0;
      stg_code <= '0;
      stg_carrier <= '0;
      stg_code_word <= '0;
      stg_fraction <= '0;
      stg_start <= '0;
    end else if (is_write && !ring_hit) begin
      unique case (addr)
        OFS_STG_SELECT: begin
          stg_input <= wdata[INPUT_W-1:0];
          stg_prn <= wdata[8+:PRN_W];
          stg_spacing <= wdata[17:16];
        end
        OFS_STG_TAPS: begin
          stg_code.taps1 <= wdata[LFSR_W-1:0];
          stg_code.taps2 <= wdata[16+:LFSR_W];
        end
        OFS_STG_INIT: begin
          stg_code.init1 <= wdata[LFSR_W-1:0];
          stg_code.init2 <= wdata[16+:LFSR_W];
        end
        OFS_STG_OUT: begin
          stg_code.out1 <= wdata[LFSR_W-1:0];
          stg_code.out2 <= wdata[16+:LFSR_W];
        end
        OFS_STG_LENGTH: begin
          stg_code.trunc1 <= wdata[CHIP_W-1:0];
          stg_code.length <= wdata[16+:CHIP_W];
        end
        OFS_STG_CARRIER: stg_carrier <= wdata;
        OFS_STG_CODE: stg_code_word <= wdata;
        OFS_STG_FRACTION: stg_fraction <= wdata;
        OFS_STG_START_LO: stg_start[31:0] <= wdata;
        OFS_STG_START_HI: stg_start[63:32] <= wdata;
        default: ;
      endcase
    end
  end

  // command issue and completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd <= '0;
      busy <= 1'b0;
      done_seen <= 1'b0;
      last_op <= CMD_NONE;
      last_channel <= '0;
      done_status <= CMD_OK;
      done_channel <= '0;
    end else begin
      if (cmd_write && !cmd_refused) begin
        cmd_valid <= 1'b1;
        cmd <= '{
            op: write_op,
            channel: wdata[8+:CHANNEL_W],
            input_sel: stg_input,
            prn: stg_prn,
            code: stg_code,
            carrier_word: stg_carrier,
            code_word: stg_code_word,
            start_count: stg_start,
            code_fraction: stg_fraction,
            spacing: stg_spacing
        };
        busy <= 1'b1;
        done_seen <= 1'b0;
        last_op <= write_op;
        last_channel <= wdata[8+:CHANNEL_W];
      end else begin
        if (cmd_ready) begin
          cmd_valid <= 1'b0;
        end
        if (host_done) begin
          busy <= 1'b0;
          done_seen <= 1'b1;
        end
      end
      if (host_done) begin
        done_status  <= cmd_done.status;
        done_channel <= cmd_done.channel;
      end
    end
  end

  // interrupt status
  always_comb begin
    irq_set = irq_src;
    irq_set[IRQ_CMD_DONE] = irq_src[IRQ_CMD_DONE] || host_done;
    irq_set[IRQ_START_FAIL] = irq_src[IRQ_START_FAIL]
        || (cmd_done_valid && cmd_done.status == CMD_START_LATE);
    irq_set[IRQ_MSG_RING] = irq_src[IRQ_MSG_RING] || ring_status[RING_MSG].advance_event;
    irq_set[IRQ_MEAS_RING] = irq_src[IRQ_MEAS_RING] || ring_status[RING_MEAS].advance_event;
    irq_set[IRQ_MSG_HALT] = irq_src[IRQ_MSG_HALT] || ring_status[RING_MSG].halt_event;
    irq_set[IRQ_MEAS_HALT] = irq_src[IRQ_MEAS_HALT] || ring_status[RING_MEAS].halt_event;
  end

  assign irq_clear = (is_write && !ring_hit && addr == OFS_IRQ_RAW) ? wdata[NUM_IRQ-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_raw <= '0;
      irq_enable <= '0;
      irq <= 1'b0;
      bus_timeouts <= '0;
    end else begin
      irq_raw <= (irq_raw & ~irq_clear) | irq_set;
      if (is_write && !ring_hit && addr == OFS_IRQ_ENABLE) begin
        irq_enable <= wdata[NUM_IRQ-1:0];
      end
      irq <= |(irq_raw & irq_enable);
      bus_timeouts <= bus_timeouts + 32'(bus_timeout);
    end
  end

  // ring controls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_enable <= '0;
      ring_base <= '0;
      ring_log2 <= '0;
      ring_wmark <= '0;
      ring_reset <= '0;
      ring_resume <= '0;
      ring_read_write <= '0;
      ring_read_value <= '0;
    end else begin
      ring_reset <= '0;
      ring_resume <= '0;
      ring_read_write <= '0;
      if (is_write && ring_hit && !error) begin
        unique case (offset)
          RING_CTRL: begin
            ring_enable[ring_sel] <= wdata[0];
            ring_reset[ring_sel]  <= wdata[1];
            ring_resume[ring_sel] <= wdata[2];
          end
          RING_BASE_LO: begin
            ring_base[ring_sel][31:0] <= wdata & ~((32'd1 << RING_SHIFT[ring_sel]) - 1);
          end
          RING_BASE_HI: ring_base[ring_sel][63:32] <= 32'(wdata[BASE_HI_W-1:0]);
          RING_SIZE: ring_log2[ring_sel] <= wdata[RING_LOG2_W-1:0];
          RING_WMARK: ring_wmark[ring_sel] <= wdata[RING_INDEX_W-1:0];
          RING_READ: begin
            ring_read_write[ring_sel] <= 1'b1;
            ring_read_value <= wdata[RING_INDEX_W-1:0];
          end
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      ring_cfg[r] = '{
          enable: ring_enable[r],
          reset_request: ring_reset[r],
          resume_request: ring_resume[r],
          base: ring_base[r],
          size_log2: ring_log2[r],
          watermark: ring_wmark[r],
          read_write: ring_read_write[r],
          read_value: ring_read_value
      };
    end
  end

`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ))
  else $error("drn_host_regs: command changed before cmd_ready");
  a_cmd_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> busy)
  else $error("drn_host_regs: command offered while not busy");
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) host_done |-> busy && !cmd_valid)
  else $error("drn_host_regs: host command done with no command outstanding");
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q |=> !ready_q)
  else $error("drn_host_regs: answered twice");
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(irq_raw & irq_enable)))
  else $error("drn_host_regs: irq does not follow raw and enable");
`endif

endmodule
