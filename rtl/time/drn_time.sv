module drn_time
  import drn_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // the time base is the same in every build
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,
    input logic sample_valid,
    output drn_tick_t tick,
    output drn_epoch_t epoch,
    input logic event_in,
    output logic pps_out,
    input drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_event,
    output logic evt_pps
);

  localparam int unsigned HALF = COUNT_W / 2;
  localparam int unsigned SUBSECOND_W = $clog2(SAMPLES_PER_SECOND);
  localparam int unsigned DELAY_W = 24;
  localparam int unsigned WIDTH_W = 30;
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned LEVEL_W = $clog2(EVENT_DEPTH + 1);
  localparam logic [31:0] ID_VALUE = 32'hD7A0_0000 | 32'(int'(REGION_TIME));
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] EPOCH_PERIOD_RESET = 32'd6_138_000;
  localparam logic [WIDTH_W-1:0] PPS_WIDTH_RESET = WIDTH_W'(6_138_000 * 10);

  // register offsets
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_COUNT_LO = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_COUNT_HI = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_OFFSET_LO = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_OFFSET_HI = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_ADJ_AT_LO = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_ADJ_AT_HI = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] REG_ADJ_OFFSET_LO = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_ADJ_OFFSET_HI = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_ADJ_CTRL = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_EPOCH_CTRL = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_EPOCH_PERIOD = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_EPOCH_NEXT_LO = 12'h038;
  localparam logic [REG_ADDR_W-1:0] REG_EPOCH_NEXT_HI = 12'h03C;
  localparam logic [REG_ADDR_W-1:0] REG_EPOCH_SKIP = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_PPS_CTRL = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_PPS_DELAY = 12'h054;
  localparam logic [REG_ADDR_W-1:0] REG_PPS_WIDTH = 12'h058;
  localparam logic [REG_ADDR_W-1:0] REG_EVT_STATUS = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_EVT_COUNT_LO = 12'h064;
  localparam logic [REG_ADDR_W-1:0] REG_EVT_COUNT_HI = 12'h068;
  localparam logic [REG_ADDR_W-1:0] REG_EVT_PHASE = 12'h06C;
  localparam logic [REG_ADDR_W-1:0] REG_EVT_POP = 12'h070;
  localparam logic [REG_ADDR_W-1:0] REG_EVT_OVERFLOW = 12'h074;

  // sample count
  logic [COUNT_W-1:0] next_count;
  logic [COUNT_W-1:0] lead_next;
  logic [COUNT_W-1:0] lead;
  logic [SUBSECOND_W-1:0] next_subsecond;
  logic [SUBSECOND_W-1:0] tick_subsecond;
  logic [1:0] carry_step;
  logic count_carry;
  logic lead_carry;

  // receiver time
  logic signed [COUNT_W-1:0] offset;
  logic [SUBSECOND_W-1:0] pps_target;
  logic [COUNT_W-1:0] adj_at;
  logic signed [COUNT_W-1:0] adj_offset;
  logic adj_armed;
  logic adj_start;
  logic adj_cancel;
  logic adj_busy;
  logic adj_done;
  logic [SUBSECOND_W-1:0] adj_target;
  logic adj_apply;

  // epochs
  logic epoch_enable;
  logic [31:0] epoch_period;
  logic [COUNT_W-1:0] epoch_next;
  logic [31:0] epoch_skip;
  logic [1:0] epoch_add;
  logic epoch_add_carry;

  // comparisons in the two cycles after each tick
  logic check;
  logic epoch_lo_lt;
  logic epoch_lo_eq;
  logic epoch_hi_lt;
  logic epoch_hi_eq;
  logic due_lo_ge;
  logic due_hi_gt;
  logic due_hi_eq;
  logic before_lo_le;
  logic before_hi_lt;
  logic before_hi_eq;
  logic pps_hit_now;
  logic pps_hit_new;
  logic epoch_equal;
  logic epoch_late;
  logic adj_due;
  logic adj_before_epoch;
  logic pps_second;

  // pps
  logic pps_enable;
  logic [DELAY_W-1:0] pps_delay;
  logic [WIDTH_W-1:0] pps_width;
  logic pps_waiting;
  logic [DELAY_W-1:0] pps_wait_left;
  logic [WIDTH_W-1:0] pps_high_left;

  // events
  logic event_pop;
  logic event_head_valid;
  logic [COUNT_W-1:0] event_head_count;
  logic [3:0] event_head_phase;
  logic [LEVEL_W-1:0] event_level;
  logic event_overflow;
  logic [31:0] event_overflow_count;

  // register access
  logic reg_pending;
  logic reg_write;
  logic [REG_ADDR_W-1:0] reg_addr;
  logic [31:0] read_data;
  logic read_hit;
  logic write_ok;
  logic write_hit;
  logic [31:0] count_hi_latch;
  logic [31:0] offset_hi_latch;

  // tick and count, the count carrying in two halves in the cycles after a tick, which
  // leaves it settled long before the next sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick <= '0;
      next_count <= '0;
      lead_next <= COUNT_W'(2);
      lead <= '0;
      next_subsecond <= '0;
      tick_subsecond <= '0;
      carry_step <= '0;
      count_carry <= 1'b0;
      lead_carry <= 1'b0;
    end else begin
      tick.valid <= sample_valid;
      carry_step <= {carry_step[0], sample_valid};
      if (sample_valid) begin
        tick.count <= next_count;
        lead <= lead_next;
        tick_subsecond <= next_subsecond;
      end
      if (carry_step[0]) begin
        {count_carry, next_count[HALF-1:0]} <= next_count[HALF-1:0] + 1'b1;
        {lead_carry, lead_next[HALF-1:0]} <= lead_next[HALF-1:0] + 1'b1;
        next_subsecond <= (next_subsecond == SUBSECOND_W'(SAMPLES_PER_SECOND - 1)) ? '0 : next_subsecond + 1'b1;
      end
      if (carry_step[1]) begin
        next_count[COUNT_W-1:HALF] <= next_count[COUNT_W-1:HALF] + HALF'(count_carry);
        lead_next[COUNT_W-1:HALF]  <= lead_next[COUNT_W-1:HALF] + HALF'(lead_carry);
      end
    end
  end

  // first compare stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check <= 1'b0;
      epoch_lo_lt <= 1'b0;
      epoch_lo_eq <= 1'b0;
      epoch_hi_lt <= 1'b0;
      epoch_hi_eq <= 1'b0;
      due_lo_ge <= 1'b0;
      due_hi_gt <= 1'b0;
      due_hi_eq <= 1'b0;
      before_lo_le <= 1'b0;
      before_hi_lt <= 1'b0;
      before_hi_eq <= 1'b0;
      pps_hit_now <= 1'b0;
      pps_hit_new <= 1'b0;
    end else begin
      check <= tick.valid;
      if (tick.valid) begin
        epoch_lo_lt <= epoch_next[HALF-1:0] < lead[HALF-1:0];
        epoch_lo_eq <= epoch_next[HALF-1:0] == lead[HALF-1:0];
        epoch_hi_lt <= epoch_next[COUNT_W-1:HALF] < lead[COUNT_W-1:HALF];
        epoch_hi_eq <= epoch_next[COUNT_W-1:HALF] == lead[COUNT_W-1:HALF];
        due_lo_ge <= tick.count[HALF-1:0] >= adj_at[HALF-1:0];
        due_hi_gt <= tick.count[COUNT_W-1:HALF] > adj_at[COUNT_W-1:HALF];
        due_hi_eq <= tick.count[COUNT_W-1:HALF] == adj_at[COUNT_W-1:HALF];
        before_lo_le <= adj_at[HALF-1:0] <= epoch_next[HALF-1:0];
        before_hi_lt <= adj_at[COUNT_W-1:HALF] < epoch_next[COUNT_W-1:HALF];
        before_hi_eq <= adj_at[COUNT_W-1:HALF] == epoch_next[COUNT_W-1:HALF];
        pps_hit_now <= tick_subsecond == pps_target;
        pps_hit_new <= tick_subsecond == adj_target;
      end
    end
  end

  assign epoch_equal = epoch_hi_eq && epoch_lo_eq;
  assign epoch_late = epoch_hi_lt || (epoch_hi_eq && epoch_lo_lt);
  assign adj_due = due_hi_gt || (due_hi_eq && due_lo_ge);
  assign adj_before_epoch = before_hi_lt || (before_hi_eq && before_lo_le);
  assign adj_apply = check && adj_armed && adj_due && !adj_cancel;
  assign pps_second = check && (adj_apply ? pps_hit_new : pps_hit_now);

  // offset adjustment
  drn_time_mod u_mod (
      .clk   (clk),
      .rst_n (rst_n),
      .start (adj_start),
      .cancel(adj_cancel),
      .value (adj_offset),
      .busy  (adj_busy),
      .done  (adj_done),
      .target(adj_target)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset <= '0;
      pps_target <= '0;
      adj_armed <= 1'b0;
    end else begin
      if (adj_cancel) begin
        adj_armed <= 1'b0;
      end else if (adj_done) begin
        adj_armed <= 1'b1;
      end else if (adj_apply) begin
        adj_armed <= 1'b0;
        offset <= adj_offset;
        pps_target <= adj_target;
      end
    end
  end

  // measurement epochs, announced on the tick two samples ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= '0;
      epoch_next <= '0;
      epoch_add <= '0;
      epoch_add_carry <= 1'b0;
      epoch_skip <= '0;
    end else begin
      epoch.valid <= 1'b0;
      epoch_add   <= '0;
      if (check && epoch_enable && (epoch_equal || epoch_late)) begin
        epoch_add[0] <= 1'b1;
        if (epoch_equal) begin
          epoch.valid  <= 1'b1;
          epoch.count  <= epoch_next;
          epoch.offset <= (adj_armed && adj_before_epoch) ? adj_offset : offset;
        end
      end
      if (write_hit && reg_addr == REG_EPOCH_SKIP) begin
        epoch_skip <= 32'(check && epoch_enable && epoch_late);
      end else begin
        epoch_skip <= epoch_skip + 32'(check && epoch_enable && epoch_late);
      end
      if (epoch_add[0]) begin
        epoch_add[1] <= 1'b1;
        {epoch_add_carry, epoch_next[HALF-1:0]} <= epoch_next[HALF-1:0] + epoch_period;
      end
      if (epoch_add[1]) begin
        epoch_next[COUNT_W-1:HALF] <= epoch_next[COUNT_W-1:HALF] + HALF'(epoch_add_carry);
      end
      if (write_hit && reg_addr == REG_EPOCH_NEXT_LO) begin
        epoch_next[HALF-1:0] <= reg_req.wdata;
      end
      if (write_hit && reg_addr == REG_EPOCH_NEXT_HI) begin
        epoch_next[COUNT_W-1:HALF] <= reg_req.wdata;
      end
    end
  end

  // pps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_waiting <= 1'b0;
      pps_wait_left <= '0;
      pps_high_left <= '0;
      pps_out <= 1'b0;
      evt_pps <= 1'b0;
    end else begin
      evt_pps <= 1'b0;
      if (pps_out) begin
        if (pps_high_left <= WIDTH_W'(1)) begin
          pps_out <= 1'b0;
        end
        pps_high_left <= pps_high_left - 1'b1;
      end
      if (pps_enable && pps_second) begin
        pps_waiting   <= 1'b1;
        pps_wait_left <= pps_delay;
      end else if (pps_waiting) begin
        if (pps_wait_left == '0) begin
          pps_waiting <= 1'b0;
          pps_out <= pps_width != '0;
          pps_high_left <= pps_width;
          evt_pps <= 1'b1;
        end else begin
          pps_wait_left <= pps_wait_left - 1'b1;
        end
      end
    end
  end

  // event capture
  assign event_pop = write_hit && reg_addr == REG_EVT_POP;

  drn_time_event #(
      .DEPTH(EVENT_DEPTH)
  ) u_event (
      .clk       (clk),
      .rst_n     (rst_n),
      .event_in  (event_in),
      .tick      (tick),
      .pop       (event_pop),
      .head_valid(event_head_valid),
      .head_count(event_head_count),
      .head_phase(event_head_phase),
      .level     (event_level),
      .overflow  (event_overflow),
      .evt_event (evt_event)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_overflow_count <= '0;
    end else if (write_hit && reg_addr == REG_EVT_OVERFLOW) begin
      event_overflow_count <= 32'(event_overflow);
    end else begin
      event_overflow_count <= event_overflow_count + 32'(event_overflow);
    end
  end

  // register access
  assign reg_pending = reg_req.valid && !reg_rsp.ready;
  assign reg_write = reg_req.write;
  assign reg_addr = {reg_req.addr[REG_ADDR_W-1:2], 2'b00};

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    write_ok  = 1'b0;
    unique case (reg_addr)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_COUNT_LO: read_data = tick.count[HALF-1:0];
      REG_COUNT_HI: read_data = count_hi_latch;
      REG_OFFSET_LO: read_data = offset[HALF-1:0];
      REG_OFFSET_HI: read_data = offset_hi_latch;
      REG_ADJ_AT_LO: begin
        read_data = adj_at[HALF-1:0];
        write_ok  = !adj_busy && !adj_armed;
      end
      REG_ADJ_AT_HI: begin
        read_data = adj_at[COUNT_W-1:HALF];
        write_ok  = !adj_busy && !adj_armed;
      end
      REG_ADJ_OFFSET_LO: begin
        read_data = adj_offset[HALF-1:0];
        write_ok  = !adj_busy && !adj_armed;
      end
      REG_ADJ_OFFSET_HI: begin
        read_data = adj_offset[COUNT_W-1:HALF];
        write_ok  = !adj_busy && !adj_armed;
      end
      REG_ADJ_CTRL: begin
        read_data = {30'd0, adj_busy, adj_armed};
        write_ok  = reg_req.wdata[1] || (!adj_busy && !adj_armed);
      end
      REG_EPOCH_CTRL: begin
        read_data = {31'd0, epoch_enable};
        write_ok  = 1'b1;
      end
      REG_EPOCH_PERIOD: begin
        read_data = epoch_period;
        write_ok  = reg_req.wdata != '0;
      end
      REG_EPOCH_NEXT_LO: begin
        read_data = epoch_next[HALF-1:0];
        write_ok  = !epoch_enable;
      end
      REG_EPOCH_NEXT_HI: begin
        read_data = epoch_next[COUNT_W-1:HALF];
        write_ok  = !epoch_enable;
      end
      REG_EPOCH_SKIP: begin
        read_data = epoch_skip;
        write_ok  = 1'b1;
      end
      REG_PPS_CTRL: begin
        read_data = {31'd0, pps_enable};
        write_ok  = 1'b1;
      end
      REG_PPS_DELAY: begin
        read_data = 32'(pps_delay);
        write_ok  = 1'b1;
      end
      REG_PPS_WIDTH: begin
        read_data = 32'(pps_width);
        write_ok  = 1'b1;
      end
      REG_EVT_STATUS: read_data = 32'(event_level);
      REG_EVT_COUNT_LO: read_data = event_head_count[HALF-1:0];
      REG_EVT_COUNT_HI: read_data = event_head_count[COUNT_W-1:HALF];
      REG_EVT_PHASE: read_data = 32'(event_head_phase);
      REG_EVT_POP: begin
        read_hit = 1'b0;
        write_ok = event_head_valid;
      end
      REG_EVT_OVERFLOW: begin
        read_data = event_overflow_count;
        write_ok  = 1'b1;
      end
      default: read_hit = 1'b0;
    endcase
  end

  assign write_hit  = reg_pending && reg_write && write_ok;
  assign adj_start  = write_hit && reg_addr == REG_ADJ_CTRL && reg_req.wdata[1:0] == 2'b01;
  assign adj_cancel = write_hit && reg_addr == REG_ADJ_CTRL && reg_req.wdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adj_at <= '0;
      adj_offset <= '0;
      epoch_enable <= 1'b0;
      epoch_period <= EPOCH_PERIOD_RESET;
      pps_enable <= 1'b0;
      pps_delay <= '0;
      pps_width <= PPS_WIDTH_RESET;
      count_hi_latch <= '0;
      offset_hi_latch <= '0;
    end else begin
      if (reg_pending && !reg_write && reg_addr == REG_COUNT_LO) begin
        count_hi_latch <= tick.count[COUNT_W-1:HALF];
      end
      if (reg_pending && !reg_write && reg_addr == REG_OFFSET_LO) begin
        offset_hi_latch <= offset[COUNT_W-1:HALF];
      end
      if (write_hit) begin
        unique case (reg_addr)
          REG_ADJ_AT_LO: adj_at[HALF-1:0] <= reg_req.wdata;
          REG_ADJ_AT_HI: adj_at[COUNT_W-1:HALF] <= reg_req.wdata;
          REG_ADJ_OFFSET_LO: adj_offset[HALF-1:0] <= reg_req.wdata;
          REG_ADJ_OFFSET_HI: adj_offset[COUNT_W-1:HALF] <= reg_req.wdata;
          REG_EPOCH_CTRL: epoch_enable <= reg_req.wdata[0];
          REG_EPOCH_PERIOD: epoch_period <= reg_req.wdata;
          REG_PPS_CTRL: pps_enable <= reg_req.wdata[0];
          REG_PPS_DELAY: pps_delay <= reg_req.wdata[DELAY_W-1:0];
          REG_PPS_WIDTH: pps_width <= reg_req.wdata[WIDTH_W-1:0];
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp.ready <= reg_pending;
      reg_rsp.error <= reg_pending && (reg_write ? !write_ok : !read_hit);
      reg_rsp.rdata <= (reg_pending && !reg_write && read_hit) ? read_data : '0;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |=> !reg_rsp.ready)
  else $error("drn_time: response held");
  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |-> $past(reg_req.valid))
  else $error("drn_time: response without a request");
  a_tick_after_sample :
  assert property (@(posedge clk) disable iff (!rst_n) sample_valid |=> tick.valid)
  else $error("drn_time: tick not one cycle after sample_valid");
  logic [COUNT_W-1:0] last_count;
  logic ticked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_count <= '0;
      ticked <= 1'b0;
    end else if (tick.valid) begin
      last_count <= tick.count;
      ticked <= 1'b1;
    end
  end

  a_tick_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick.valid |-> (ticked ? tick.count == last_count + 1'b1 : tick.count == '0))
  else $error("drn_time: tick count not consecutive");
  a_epoch_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch.valid |-> tick.count + COUNT_W'(2) == epoch.count)
  else $error("drn_time: epoch not announced two samples ahead");
  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_valid |=> !sample_valid [* SAMPLE_PERIOD - 1])
  else $error("drn_time: samples closer than a period");
  a_pps_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) evt_pps |-> pps_out || pps_width == '0)
  else $error("drn_time: pps event without output");
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req.valid && !reg_rsp.ready |=> reg_req.valid && $stable(
      reg_req
  ))
  else $error("drn_time: register request dropped before its response");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
