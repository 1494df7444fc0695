module drn_acq_regs
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    localparam int unsigned CHANNELS = Cfg.num_channels,
    localparam int unsigned CHANNEL_INDEX_W = $clog2(CHANNELS)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  drn_reg_req_t                            reg_req,
    output drn_reg_rsp_t                            reg_rsp,
    input  logic                                    research_valid,
    output logic                                    research_ready,
    input  drn_research_t                           research,
    input  logic          [CHANNELS-1:0][GEN_W-1:0] chan_gen,
    output logic                                    job_valid,
    output acq_job_t                                job,
    output acq_cfg_t                                cfg,
    output logic                                    abort,
    input  logic                                    busy,
    input  logic                                    result_write,
    input  acq_result_t                             result
);

  localparam logic [31:0] ID_VALUE = 32'hD7A0_0000 | 32'(REGION_ACQ);
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // register offsets
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_CMD = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_REQ_CTRL = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_REQ_RANGE = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_REQ_NCO = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_REQ_THRESH = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] REG_CODE_TAPS = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_CODE_INIT = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_CODE_OUT = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_CODE_LENGTH = 12'h02C;
  localparam logic [REG_ADDR_W-1:0] REG_SCALE = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_DRIFT = 12'h044;
  localparam logic [REG_ADDR_W-1:0] REG_VERIFY = 12'h048;
  localparam logic [REG_ADDR_W-1:0] REG_EDGE = 12'h04C;
  localparam logic [REG_ADDR_W-1:0] REG_MAX_AGE = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_RESEARCH = 12'h054;
  localparam logic [REG_ADDR_W-1:0] REG_RESEARCH_THRESH = 12'h058;
  localparam logic [REG_ADDR_W-1:0] REG_CYCLES = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_SEARCHES = 12'h064;
  localparam logic [REG_ADDR_W-1:0] REG_DROPS = 12'h068;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT = 12'h080;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_PHASE = 12'h084;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_DOPPLER = 12'h088;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_PEAK = 12'h08C;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_SECOND = 12'h090;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_FLOOR = 12'h094;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_COUNT_LO = 12'h098;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_COUNT_HI = 12'h09C;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_AGE = 12'h0A0;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_FINE = 12'h0A4;

  // CMD fields
  localparam int unsigned CMD_SUBMIT = 0;
  localparam int unsigned CMD_ABORT = 1;
  localparam int unsigned CMD_FLUSH = 2;

  // staging
  logic [INPUT_W-1:0] stage_input;
  logic [PRN_W-1:0] stage_prn;
  logic [3:0] stage_noncoh;
  logic stage_full;
  logic stage_verify;
  logic stage_fresh;
  logic stage_handover;
  logic [CHANNEL_W-1:0] stage_channel;
  logic [PHASE_W-1:0] stage_start;
  logic [PASS_W-1:0] stage_passes;
  logic [31:0] stage_nco;
  logic [15:0] stage_alpha;
  logic [15:0] stage_beta;
  drn_code_t stage_code;

  acq_result_t result_q;
  logic [31:0] searches;
  logic [15:0] duplicate_drops;
  logic [15:0] stale_drops;
  logic [CHANNELS-1:0] pending_valid;
  logic [CHANNELS-1:0][GEN_W-1:0] pending_gen;

  logic access;
  logic is_write;
  logic answered;
  logic error;
  logic [31:0] rdata;
  logic submit;
  logic submit_ok;
  logic submit_refused;
  logic flush;
  acq_job_t host_job;
  acq_job_t research_job;
  logic research_duplicate;
  logic research_push;
  logic research_in_valid;
  logic research_in_ready;
  logic research_q_valid;
  logic research_q_ready;
  drn_research_t research_q;
  logic out_of_reset;

  // queue
  logic queue_push;
  acq_job_t queue_in;
  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  acq_job_t queue_head;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic head_stale;
  acq_job_t slots[QUEUE_DEPTH];
  acq_job_t next_slots[QUEUE_DEPTH];
  acq_job_t kept[QUEUE_DEPTH];
  logic [QUEUE_COUNT_W-1:0] kept_count;
  logic [QUEUE_COUNT_W-1:0] next_count;
  logic head_kept;

  assign access = reg_req.valid && !answered;
  assign is_write = access && reg_req.write;

  assign host_job = '{
          req: '{
              input_sel: stage_input,
              prn: stage_prn,
              code: stage_code,
              full: stage_full,
              start_phase: stage_start,
              num_passes: stage_passes,
              noncoh: stage_noncoh,
              nco_offset: stage_nco,
              alpha: stage_alpha,
              beta: stage_beta,
              verify: stage_verify,
              fresh: stage_fresh,
              handover: stage_handover,
              channel: stage_channel,
              gen: stage_handover ? chan_gen[stage_channel] : '0,
              research: 1'b0
          },
          phase_count: '0
      };

  assign research_job = '{
          req: '{
              input_sel: research_q.input_sel,
              prn: research_q.prn,
              code: research_q.code,
              full: 1'b0,
              start_phase: research_q.centre_phase,
              num_passes: PASS_W'(1),
              noncoh: cfg.research_noncoh,
              nco_offset: research_q.doppler,
              alpha: cfg.research_alpha,
              beta: cfg.research_beta,
              verify: 1'b0,
              fresh: 1'b1,
              handover: 1'b1,
              channel: research_q.channel,
              gen: research_q.gen,
              research: 1'b1
          },
          phase_count: research_q.phase_count
      };

  // submit checks
  assign submit = is_write && reg_req.addr == REG_CMD && reg_req.wdata[CMD_SUBMIT];
  assign submit_ok = queue_ready && !reg_req.wdata[CMD_FLUSH] && stage_noncoh != '0 &&
      stage_noncoh <= 4'(MAX_NONCOH) && stage_start < PHASE_W'(HALF_CHIP_PHASES) &&
      (stage_full || stage_passes != '0) &&
      (!stage_handover || int'(stage_channel) < CHANNELS) &&
      stage_code.length == CHIP_W'(CODE_LENGTH);
  assign submit_refused = submit && !submit_ok;

  // a refused submit neither aborts nor flushes
  assign flush = is_write && reg_req.addr == REG_CMD && reg_req.wdata[CMD_FLUSH] && !submit_refused;

  // the port ready is a flop of the input register, so no path runs from the request of drn_trk
  // through the duplicate lookup and the submit arbitration back to drn_trk
  assign research_in_valid = research_valid && out_of_reset;
  assign research_ready = research_in_ready && out_of_reset;

  drn_skid #(
      .T(drn_research_t)
  ) u_research_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (research_in_valid),
      .in_ready (research_in_ready),
      .in_data  (research),
      .out_valid(research_q_valid),
      .out_ready(research_q_ready),
      .out_data (research_q)
  );

  // a host submit wins the queue port over a re-search
  assign research_duplicate = pending_valid[CHANNEL_INDEX_W'(research_q.channel)] &&
      pending_gen[CHANNEL_INDEX_W'(research_q.channel)] == research_q.gen;
  assign research_q_ready = research_duplicate || (queue_ready && !(submit && submit_ok));
  assign research_push = research_q_valid && research_q_ready && !research_duplicate;

  assign queue_push = (submit && submit_ok) || research_push;
  assign queue_in = (submit && submit_ok) ? host_job : research_job;

  assign head_stale = queue_head.req.research &&
      queue_head.req.gen != chan_gen[queue_head.req.channel];
  assign job_valid = queue_valid && !head_stale;
  assign job = queue_head;
  // the sequencer takes the head whenever it is idle and the head is current, so the pop
  // is formed here from busy rather than from job_pop, which would loop through drn_acq_ctrl
  assign queue_pop = queue_valid && (head_stale || !busy);

  // queue, oldest entry in slot 0
  assign queue_ready = queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign queue_valid = queue_count != '0;
  assign queue_head = slots[0];

  // re-searches behind the head that a flush keeps, in order
  always_comb begin
    kept = slots;
    kept_count = '0;
    for (int j = 1; j < QUEUE_DEPTH; j++) begin
      if (QUEUE_COUNT_W'(j) < queue_count && slots[j].req.research) begin
        kept[kept_count[QUEUE_COUNT_W-2:0]] = slots[j];
        kept_count = kept_count + 1'b1;
      end
    end
  end

  // the flush is resolved from the slots alone and the pop only picks a result at the end,
  // because the pop comes late through the generation check of the head
  assign head_kept = queue_valid && slots[0].req.research && !queue_pop;

  always_comb begin
    next_slots = slots;
    next_count = queue_count;
    if (flush) begin
      if (head_kept) begin
        for (int k = 1; k < QUEUE_DEPTH; k++) begin
          next_slots[k] = kept[k-1];
        end
        next_count = kept_count + 1'b1;
      end else begin
        next_slots = kept;
        next_count = kept_count;
      end
    end else if (queue_pop) begin
      for (int k = 0; k < QUEUE_DEPTH - 1; k++) begin
        next_slots[k] = slots[k+1];
      end
      next_count = queue_count - 1'b1;
    end
    if (queue_push) begin
      next_slots[next_count[QUEUE_COUNT_W-2:0]] = queue_in;
      next_count = next_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= next_count;
    end
  end

  // entries need no reset, because only slots below the count are read
  always_ff @(posedge clk) begin
    slots <= next_slots;
  end

  // no re-search is taken while the unit is held in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  // pending re-search generation per channel
  // a leaving entry clears only its own generation, so a newer re-search queued behind an
  // older one of the same channel stays pending, and an arrival in the same cycle wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= '0;
      pending_gen   <= '0;
    end else begin
      if (queue_pop && queue_head.req.research &&
          pending_gen[CHANNEL_INDEX_W'(queue_head.req.channel)] == queue_head.req.gen) begin
        pending_valid[CHANNEL_INDEX_W'(queue_head.req.channel)] <= 1'b0;
      end
      if (research_push) begin
        pending_valid[CHANNEL_INDEX_W'(research_q.channel)] <= 1'b1;
        pending_gen[CHANNEL_INDEX_W'(research_q.channel)]   <= research_q.gen;
      end
    end
  end

  // counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searches <= '0;
      duplicate_drops <= '0;
      stale_drops <= '0;
      result_q <= '0;
    end else begin
      if (result_write) begin
        result_q <= result;
        searches <= searches + 1'b1;
      end
      if (research_q_valid && research_q_ready && research_duplicate && duplicate_drops != '1) begin
        duplicate_drops <= duplicate_drops + 1'b1;
      end
      if (queue_valid && head_stale && stale_drops != '1) begin
        stale_drops <= stale_drops + 1'b1;
      end
    end
  end

  // window counts beyond 10 would break the no-saturation bound of the noncoherent cells
  function automatic logic [3:0] clamp_noncoh(logic [3:0] value);
    if (value == '0) begin
      return 4'd1;
    end
    if (value > 4'(MAX_NONCOH)) begin
      return 4'(MAX_NONCOH);
    end
    return value;
  endfunction

  // register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_input <= '0;
      stage_prn <= '0;
      stage_noncoh <= '0;
      stage_full <= 1'b0;
      stage_verify <= 1'b0;
      stage_fresh <= 1'b0;
      stage_handover <= 1'b0;
      stage_channel <= '0;
      stage_start <= '0;
      stage_passes <= '0;
      stage_nco <= '0;
      stage_alpha <= SEARCH_ALPHA_RESET;
      stage_beta <= SEARCH_BETA_RESET;
      stage_code <= '0;
      cfg <= '{
          drift: DRIFT_RESET,
          partial_shift: PARTIAL_SHIFT_RESET,
          power_shift: POWER_SHIFT_RESET,
          verify_alpha: VERIFY_ALPHA_RESET,
          edge_alpha: EDGE_ALPHA_RESET,
          edge_noncoh: EDGE_NONCOH_RESET,
          max_age: MAX_AGE_RESET,
          research_noncoh: RESEARCH_NONCOH_RESET,
          research_alpha: RESEARCH_ALPHA_RESET,
          research_beta: RESEARCH_BETA_RESET
      };
    end else if (is_write && !error) begin
      case (reg_req.addr)
        REG_REQ_CTRL: begin
          stage_input <= reg_req.wdata[1:0];
          stage_prn <= reg_req.wdata[13:8];
          stage_noncoh <= reg_req.wdata[19:16];
          stage_full <= reg_req.wdata[20];
          stage_verify <= reg_req.wdata[21];
          stage_fresh <= reg_req.wdata[22];
          stage_handover <= reg_req.wdata[23];
          stage_channel <= reg_req.wdata[30:24];
        end
        REG_REQ_RANGE: begin
          stage_start  <= reg_req.wdata[14:0];
          stage_passes <= reg_req.wdata[22:16];
        end
        REG_REQ_NCO: stage_nco <= reg_req.wdata;
        REG_REQ_THRESH: begin
          stage_alpha <= reg_req.wdata[15:0];
          stage_beta  <= reg_req.wdata[31:16];
        end
        REG_CODE_TAPS: begin
          stage_code.taps1 <= reg_req.wdata[13:0];
          stage_code.taps2 <= reg_req.wdata[29:16];
        end
        REG_CODE_INIT: begin
          stage_code.init1 <= reg_req.wdata[13:0];
          stage_code.init2 <= reg_req.wdata[29:16];
        end
        REG_CODE_OUT: begin
          stage_code.out1 <= reg_req.wdata[13:0];
          stage_code.out2 <= reg_req.wdata[29:16];
        end
        REG_CODE_LENGTH: begin
          stage_code.trunc1 <= reg_req.wdata[13:0];
          stage_code.length <= reg_req.wdata[29:16];
        end
        REG_SCALE: begin
          cfg.partial_shift <= reg_req.wdata[2:0];
          cfg.power_shift   <= reg_req.wdata[12:8];
        end
        REG_DRIFT: cfg.drift <= reg_req.wdata[15:0];
        REG_VERIFY: begin
          cfg.verify_alpha <= reg_req.wdata[15:0];
          cfg.edge_alpha   <= reg_req.wdata[31:16];
        end
        REG_EDGE: cfg.edge_noncoh <= clamp_noncoh(reg_req.wdata[3:0]);
        REG_MAX_AGE: cfg.max_age <= reg_req.wdata;
        REG_RESEARCH: cfg.research_noncoh <= clamp_noncoh(reg_req.wdata[3:0]);
        REG_RESEARCH_THRESH: begin
          cfg.research_alpha <= reg_req.wdata[15:0];
          cfg.research_beta  <= reg_req.wdata[31:16];
        end
        default: ;
      endcase
    end
  end

  assign abort = is_write && reg_req.addr == REG_CMD && reg_req.wdata[CMD_ABORT] && !submit_refused;

  // decode, read data and refusals
  always_comb begin
    rdata = '0;
    error = 1'b0;
    case (reg_req.addr)
      REG_ID: begin
        rdata = ID_VALUE;
        error = reg_req.write;
      end
      REG_VERSION: begin
        rdata = VERSION_VALUE;
        error = reg_req.write;
      end
      REG_CMD: error = reg_req.write && reg_req.wdata[CMD_SUBMIT] && !submit_ok;
      REG_STATUS: begin
        rdata = {16'(queue_count), 14'd0, !queue_ready, busy};
        error = reg_req.write;
      end
      REG_REQ_CTRL:
      rdata = {
        1'b0,
        stage_channel,
        stage_handover,
        stage_fresh,
        stage_verify,
        stage_full,
        stage_noncoh,
        2'd0,
        stage_prn,
        6'd0,
        stage_input
      };
      REG_REQ_RANGE: rdata = {9'd0, stage_passes, 1'b0, stage_start};
      REG_REQ_NCO: rdata = stage_nco;
      REG_REQ_THRESH: rdata = {stage_beta, stage_alpha};
      REG_CODE_TAPS: rdata = {2'd0, stage_code.taps2, 2'd0, stage_code.taps1};
      REG_CODE_INIT: rdata = {2'd0, stage_code.init2, 2'd0, stage_code.init1};
      REG_CODE_OUT: rdata = {2'd0, stage_code.out2, 2'd0, stage_code.out1};
      REG_CODE_LENGTH: rdata = {2'd0, stage_code.length, 2'd0, stage_code.trunc1};
      REG_SCALE: rdata = {19'd0, cfg.power_shift, 5'd0, cfg.partial_shift};
      REG_DRIFT: rdata = {16'd0, cfg.drift};
      REG_VERIFY: rdata = {cfg.edge_alpha, cfg.verify_alpha};
      REG_EDGE: rdata = {28'd0, cfg.edge_noncoh};
      REG_MAX_AGE: rdata = cfg.max_age;
      REG_RESEARCH: rdata = {28'd0, cfg.research_noncoh};
      REG_RESEARCH_THRESH: rdata = {cfg.research_beta, cfg.research_alpha};
      REG_CYCLES: begin
        rdata = result_q.cycles;
        error = reg_req.write;
      end
      REG_SEARCHES: begin
        rdata = searches;
        error = reg_req.write;
      end
      REG_DROPS: begin
        rdata = {stale_drops, duplicate_drops};
        error = reg_req.write;
      end
      REG_RESULT: begin
        rdata = {
          9'd0,
          result_q.channel,
          2'd0,
          result_q.prn,
          result_q.reused,
          result_q.research,
          result_q.handed_over,
          result_q.edge_alias,
          1'b0,
          result_q.outcome
        };
        error = reg_req.write;
      end
      REG_RESULT_PHASE: begin
        rdata = 32'(result_q.phase);
        error = reg_req.write;
      end
      REG_RESULT_DOPPLER: begin
        rdata = result_q.doppler;
        error = reg_req.write;
      end
      REG_RESULT_PEAK: begin
        rdata = 32'(result_q.peak);
        error = reg_req.write;
      end
      REG_RESULT_SECOND: begin
        rdata = 32'(result_q.second);
        error = reg_req.write;
      end
      REG_RESULT_FLOOR: begin
        rdata = 32'(result_q.floor);
        error = reg_req.write;
      end
      REG_RESULT_COUNT_LO: begin
        rdata = result_q.capture_count[31:0];
        error = reg_req.write;
      end
      REG_RESULT_COUNT_HI: begin
        rdata = result_q.capture_count[63:32];
        error = reg_req.write;
      end
      REG_RESULT_AGE: begin
        rdata = result_q.age;
        error = reg_req.write;
      end
      REG_RESULT_FINE: begin
        rdata = 32'(signed'(result_q.code_fine));
        error = reg_req.write;
      end
      default: error = 1'b1;
    endcase
  end

  // one answer per request, in the cycle after it is seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered <= 1'b0;
      reg_rsp  <= '0;
    end else begin
      answered <= access;
      reg_rsp.ready <= access;
      reg_rsp.error <= access && error;
      reg_rsp.rdata <= (access && !reg_req.write) ? rdata : '0;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |-> $past(reg_req.valid))
  else $error("drn_acq_regs: answer without a request");
  a_rsp_single :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |=> !reg_rsp.ready)
  else $error("drn_acq_regs: answer held for two cycles");
  a_research_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      research_valid && !research_ready |=> research_valid && $stable(
      research
  ))
  else $error("drn_acq_regs: re-search request changed while waiting");
  a_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_ready)
  else $error("drn_acq_regs: push into a full queue");
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH))
  else $error("drn_acq_regs: queue count out of range");
  a_flush_keeps_research :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !queue_valid || queue_head.req.research)
  else $error("drn_acq_regs: host request left after a flush");
  a_research_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      research_valid |-> int'(research.channel) < CHANNELS)
  else $error("drn_acq_regs: re-search for channel %0d", research.channel);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
