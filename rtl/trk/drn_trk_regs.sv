module drn_trk_regs
  import drn_pkg::*;
  import drn_trk_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  drn_reg_req_t                        reg_req,
    output drn_reg_rsp_t                        reg_rsp,
    output trk_cfg_t                            cfg,
    input  logic         [    NUM_COUNTERS-1:0] count_up,
    input  trk_status_t  [Cfg.num_channels-1:0] status
);

  localparam int unsigned NUM_CHANNELS = Cfg.num_channels;
  localparam logic [31:0] ID_VALUE = 32'hD7A0_0000 | 32'(REGION_TRK);
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;

  localparam logic [REG_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] ADDR_GAIN0 = 12'h010;
  localparam logic [REG_ADDR_W-1:0] ADDR_GAIN1 = 12'h030;
  localparam logic [REG_ADDR_W-1:0] ADDR_DLL0 = 12'h050;
  localparam logic [REG_ADDR_W-1:0] ADDR_DLL1 = 12'h054;
  localparam logic [REG_ADDR_W-1:0] ADDR_WEAK_CN0 = 12'h058;
  localparam logic [REG_ADDR_W-1:0] ADDR_PL_HOLD = 12'h05C;
  localparam logic [REG_ADDR_W-1:0] ADDR_FILTER = 12'h060;
  localparam logic [REG_ADDR_W-1:0] ADDR_PL_THRESH = 12'h064;
  localparam logic [REG_ADDR_W-1:0] ADDR_PL_CONFIRM = 12'h068;
  localparam logic [REG_ADDR_W-1:0] ADDR_CL_THRESH = 12'h06C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CL_LIMIT = 12'h070;
  localparam logic [REG_ADDR_W-1:0] ADDR_FL_THRESH = 12'h074;
  localparam logic [REG_ADDR_W-1:0] ADDR_FL_CONFIRM = 12'h078;
  localparam logic [REG_ADDR_W-1:0] ADDR_MAX_ATTEMPTS = 12'h07C;
  localparam logic [REG_ADDR_W-1:0] ADDR_HO_MARGIN = 12'h080;
  localparam logic [REG_ADDR_W-1:0] ADDR_HO_SPACING = 12'h084;
  localparam logic [REG_ADDR_W-1:0] ADDR_CODE_NOMINAL = 12'h088;
  localparam logic [REG_ADDR_W-1:0] ADDR_PULL_LIMIT = 12'h08C;
  localparam logic [REG_ADDR_W-1:0] ADDR_IF = 12'h090;
  localparam logic [REG_ADDR_W-1:0] ADDR_COUNTERS = 12'h0A0;
  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS = 12'h400;

  localparam int unsigned GAIN_REGS = 5;
  localparam int unsigned GAIN_REG_W = SHIFT_W + MANT_W;

  // reset gains give a 20 Hz pll and 2.7 Hz fll unlocked, a 10 Hz pll and no fll in lock
  localparam trk_gain_set_t GAINS_UNLOCKED = '{
      pll_p: '{shift: 5'd0, mant: 16'd65535},
      pll_w: '{shift: 5'd6, mant: 16'd51227},
      pll_a: '{shift: 5'd11, mant: 16'd37992},
      fll_w: '{shift: 5'd1, mant: 16'd47791},
      fll_a: '{shift: 5'd0, mant: 16'd0}
  };
  localparam trk_gain_set_t GAINS_LOCKED = '{
      pll_p: '{shift: 5'd0, mant: 16'd34251},
      pll_w: '{shift: 5'd8, mant: 16'd51227},
      pll_a: '{shift: 5'd14, mant: 16'd37992},
      fll_w: '{shift: 5'd0, mant: 16'd0},
      fll_a: '{shift: 5'd0, mant: 16'd0}
  };

  logic request;
  logic write;
  logic [REG_ADDR_W-1:0] addr;
  logic [31:0] wdata;
  logic [31:0] rdata;
  logic error;
  logic [NUM_COUNTERS-1:0] count_clear;
  logic [NUM_COUNTERS-1:0][31:0] counter;
  logic [REG_ADDR_W-1:0] status_offset;
  logic [REG_ADDR_W-3:0] status_index;
  logic unused_offset;

  assign request = reg_req.valid && !reg_rsp.ready;
  assign write = reg_req.write;
  assign addr = reg_req.addr;
  assign wdata = reg_req.wdata;
  assign status_offset = addr - ADDR_STATUS;
  assign status_index = status_offset[REG_ADDR_W-1:2];
  assign unused_offset = ^status_offset[1:0];

  function automatic logic [31:0] gain_word(trk_gain_t gain);
    return 32'({gain.shift, gain.mant});
  endfunction

  function automatic logic [31:0] status_word(trk_status_t s);
    return {
      2'd0,
      s.research_waiting,
      s.released,
      s.outcome,
      s.loss,
      s.research,
      s.cn0,
      s.attempts,
      s.sense,
      s.phase_lock,
      s.code_lock,
      s.active,
      s.gen
    };
  endfunction

  function automatic trk_gain_set_t set_gain(trk_gain_set_t set, int unsigned index,
                                             trk_gain_t gain);
    trk_gain_set_t result;
    result = set;
    case (index)
      0: result.pll_p = gain;
      1: result.pll_w = gain;
      2: result.pll_a = gain;
      3: result.fll_w = gain;
      default: result.fll_a = gain;
    endcase
    return result;
  endfunction

  function automatic trk_gain_t get_gain(trk_gain_set_t set, int unsigned index);
    trk_gain_t result;
    case (index)
      0: result = set.pll_p;
      1: result = set.pll_w;
      2: result = set.pll_a;
      3: result = set.fll_w;
      default: result = set.fll_a;
    endcase
    return result;
  endfunction

  // read decode
  always_comb begin
    rdata = '0;
    error = 1'b0;
    count_clear = '0;
    if (addr[1:0] != 2'b00) begin
      error = 1'b1;
    end else if (addr >= ADDR_STATUS) begin
      if (write || 32'(status_index) >= NUM_CHANNELS) begin
        error = 1'b1;
      end else begin
        rdata = status_word(status[status_index]);
      end
    end else begin
      case (addr)
        ADDR_ID: begin
          rdata = ID_VALUE;
          error = write;
        end
        ADDR_VERSION: begin
          rdata = VERSION_VALUE;
          error = write;
        end
        ADDR_DLL0: rdata = gain_word(cfg.dll[0]);
        ADDR_DLL1: rdata = gain_word(cfg.dll[1]);
        ADDR_WEAK_CN0: rdata = 32'(cfg.weak_cn0);
        ADDR_FILTER: rdata = 32'({cfg.fl_k, cfg.pl_k, cfg.cn0_k});
        ADDR_PL_THRESH: rdata = 32'(cfg.pl_thresh);
        ADDR_PL_HOLD: rdata = 32'(cfg.pl_hold);
        ADDR_PL_CONFIRM: rdata = 32'(cfg.pl_confirm);
        ADDR_CL_THRESH: rdata = 32'(cfg.cl_thresh);
        ADDR_CL_LIMIT: rdata = 32'(cfg.cl_limit);
        ADDR_FL_THRESH: rdata = 32'(cfg.fl_thresh);
        ADDR_FL_CONFIRM: rdata = 32'(cfg.fl_confirm);
        ADDR_MAX_ATTEMPTS: rdata = 32'(cfg.max_attempts);
        ADDR_HO_MARGIN: rdata = 32'(cfg.ho_margin);
        ADDR_HO_SPACING: rdata = 32'(cfg.ho_spacing);
        ADDR_CODE_NOMINAL: rdata = cfg.code_nominal;
        ADDR_PULL_LIMIT: rdata = 32'(cfg.pull_limit);
        default: begin
          error = 1'b1;
          for (int unsigned k = 0; k < GAIN_REGS; k++) begin
            if (addr == ADDR_GAIN0 + REG_ADDR_W'(4 * k)) begin
              rdata = gain_word(get_gain(cfg.gains[0], k));
              error = 1'b0;
            end
            if (addr == ADDR_GAIN1 + REG_ADDR_W'(4 * k)) begin
              rdata = gain_word(get_gain(cfg.gains[1], k));
              error = 1'b0;
            end
          end
          for (int unsigned k = 0; k < MAX_INPUTS; k++) begin
            if (addr == ADDR_IF + REG_ADDR_W'(4 * k)) begin
              rdata = cfg.if_word[k];
              error = 1'b0;
            end
          end
          for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
            if (addr == ADDR_COUNTERS + REG_ADDR_W'(4 * k)) begin
              rdata = counter[k];
              error = 1'b0;
              count_clear[k] = write;
            end
          end
        end
      endcase
    end
    if (!request) begin
      count_clear = '0;
    end
  end

  // configuration writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg.gains[0] <= GAINS_UNLOCKED;
      cfg.gains[1] <= GAINS_LOCKED;
      cfg.dll[0] <= '{shift: 5'd22, mant: 16'd35826};
      cfg.dll[1] <= '{shift: 5'd24, mant: 16'd35826};
      cfg.weak_cn0 <= 8'd140;
      cfg.cn0_k <= 4'd5;
      cfg.pl_k <= 4'd4;
      cfg.fl_k <= 4'd6;
      cfg.pl_thresh <= 16'd16384;
      cfg.pl_hold <= 16'd8192;
      cfg.pl_confirm <= 8'd180;
      cfg.cl_thresh <= 8'd104;
      cfg.cl_limit <= 10'd200;
      cfg.pull_limit <= 11'd2000;
      cfg.fl_thresh <= 20'd131072;
      cfg.fl_confirm <= 8'd50;
      cfg.max_attempts <= 4'd3;
      cfg.ho_margin <= 24'd122760;
      cfg.ho_spacing <= 2'd3;
      cfg.code_nominal <= 32'd715827883;
      cfg.if_word <= '0;
    end else if (request && write && !error) begin
      case (addr)
        ADDR_DLL0: cfg.dll[0] <= wdata[GAIN_REG_W-1:0];
        ADDR_DLL1: cfg.dll[1] <= wdata[GAIN_REG_W-1:0];
        ADDR_WEAK_CN0: cfg.weak_cn0 <= wdata[CN0_W-1:0];
        ADDR_FILTER: begin
          cfg.cn0_k <= wdata[3:0];
          cfg.pl_k  <= wdata[7:4];
          cfg.fl_k  <= wdata[11:8];
        end
        ADDR_PL_THRESH: cfg.pl_thresh <= wdata[15:0];
        ADDR_PL_HOLD: cfg.pl_hold <= wdata[15:0];
        ADDR_PL_CONFIRM: cfg.pl_confirm <= wdata[PL_COUNT_W-1:0];
        ADDR_CL_THRESH: cfg.cl_thresh <= wdata[CN0_W-1:0];
        ADDR_CL_LIMIT: cfg.cl_limit <= wdata[CL_COUNT_W-1:0];
        ADDR_FL_THRESH: cfg.fl_thresh <= wdata[ANGLE_W-1:0];
        ADDR_FL_CONFIRM: cfg.fl_confirm <= wdata[FL_COUNT_W-1:0];
        ADDR_MAX_ATTEMPTS: cfg.max_attempts <= wdata[ATTEMPT_W-1:0];
        ADDR_HO_MARGIN: cfg.ho_margin <= wdata[MARGIN_W-1:0];
        ADDR_HO_SPACING: cfg.ho_spacing <= wdata[1:0];
        ADDR_CODE_NOMINAL: cfg.code_nominal <= wdata;
        ADDR_PULL_LIMIT: cfg.pull_limit <= wdata[PULL_COUNT_W-1:0];
        default: begin
          for (int unsigned k = 0; k < GAIN_REGS; k++) begin
            if (addr == ADDR_GAIN0 + REG_ADDR_W'(4 * k)) begin
              cfg.gains[0] <= set_gain(cfg.gains[0], k, wdata[GAIN_REG_W-1:0]);
            end
            if (addr == ADDR_GAIN1 + REG_ADDR_W'(4 * k)) begin
              cfg.gains[1] <= set_gain(cfg.gains[1], k, wdata[GAIN_REG_W-1:0]);
            end
          end
          for (int unsigned k = 0; k < MAX_INPUTS; k++) begin
            if (addr == ADDR_IF + REG_ADDR_W'(4 * k)) begin
              cfg.if_word[k] <= wdata;
            end
          end
        end
      endcase
    end
  end

  // counters saturate, and a write clears and wins over an increment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
        if (count_clear[k]) begin
          counter[k] <= '0;
        end else if (count_up[k] && counter[k] != '1) begin
          counter[k] <= counter[k] + 1'b1;
        end
      end
    end
  end

  // one answer per request, in the cycle after it is first seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp.ready <= request;
      reg_rsp.error <= request && error;
      reg_rsp.rdata <= request ? rdata : '0;
    end
  end

`ifndef SYNTHESIS
  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |=> !reg_rsp.ready)
  else $error("drn_trk_regs: two answers in a row");
  a_answer_pending :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |-> $past(reg_req.valid))
  else $error("drn_trk_regs: answer without a request");
`endif

endmodule
