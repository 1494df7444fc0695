module drn_fe
  import drn_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // every front end is built alike, so the configuration is taken only for uniformity
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [3:0] in_i,
    input logic [3:0] in_q,
    input logic master_strobe,
    output logic strobe,
    output logic sample_valid,
    output drn_sample_t sample,
    output logic snap_valid,
    output drn_snap_sample_t snap_sample,
    input drn_cap_ctl_t cap_ctl,
    input drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp,
    output logic evt_blank_cap,
    output logic evt_sat,
    output logic if_write
);

  localparam int unsigned FRAC = 12;
  localparam int unsigned DC_W = 4 + FRAC;
  localparam int unsigned Y_W = DC_W + 1;
  localparam int unsigned LEN_W = 20;
  localparam int unsigned CODES = 16;
  localparam logic signed [3:0] OUT_MAX = 4'sd7;
  localparam logic [3:0] CODE_MAX = 4'h7;
  localparam logic [3:0] CODE_MIN = 4'h8;
  localparam logic [31:0] ID_VALUE = 32'hD7A0_0000 | 32'(int'(REGION_FE0) + INDEX);
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // register offsets
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_IF_WORD = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_STAT_LEN = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_SAT_LIMIT = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_NCO_OFFSET = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_EARLY = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_STALE = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_UNDERRUN = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_DC_I = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_DC_Q = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_SNAP_MAG = 12'h038;
  localparam logic [REG_ADDR_W-1:0] REG_SNAP_THRESH = 12'h03C;
  localparam logic [REG_ADDR_W-1:0] REG_STAT_SEQ = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_STAT_MAG = 12'h044;
  localparam logic [REG_ADDR_W-1:0] REG_STAT_POW = 12'h048;
  localparam logic [REG_ADDR_W-1:0] REG_STAT_SAT = 12'h04C;
  localparam logic [REG_ADDR_W-1:0] REG_STAT_BLANK = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_CLEAN_CTRL = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_THRESH = 12'h064;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_SHIFT = 12'h068;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_WINDOW = 12'h06C;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_CAP = 12'h070;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_SETTLE = 12'h074;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_EST = 12'h078;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_CAPS = 12'h07C;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_CFG = 12'h080;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH0_ZI = 12'h088;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH0_ZQ = 12'h08C;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH1_ZI = 12'h090;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH1_ZQ = 12'h094;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_RESUME = 12'h098;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_CLIP = 12'h09C;
  localparam logic [REG_ADDR_W-1:0] REG_HIST_I = 12'h100;
  localparam logic [REG_ADDR_W-1:0] REG_HIST_Q = 12'h140;

  // control fields
  typedef struct packed {
    logic [2:0] req_shift;
    logic [3:0] dc_shift;
    logic dc_enable;
  } ctrl_t;

  localparam ctrl_t CTRL_RESET = '{req_shift: 3'd0, dc_shift: 4'd10, dc_enable: 1'b1};

  // interference mitigation fields
  typedef struct packed {
    logic [1:0] notch_enable;
    logic blank_enable;
    logic clean_enable;
  } clean_ctrl_t;

  typedef struct packed {
    logic [7:0]  thresh;
    logic [4:0]  est_shift;
    logic [4:0]  slow_shift;
    logic [3:0]  pre;
    logic [7:0]  post;
    logic [15:0] cap;
    logic [15:0] settle;
    logic [15:0] resume;
    logic [7:0]  clip;
    logic [3:0]  pole_shift;
    logic [4:0]  step_shift;
  } clean_cfg_t;

  localparam clean_cfg_t CLEAN_CFG_RESET = '{
      thresh: 8'd192,
      est_shift: 5'd10,
      slow_shift: 5'd16,
      pre: 4'd2,
      post: 8'd8,
      cap: 16'd1024,
      settle: 16'd4096,
      resume: 16'd64,
      clip: 8'd12,
      pole_shift: 4'd4,
      step_shift: 5'd14
  };
  localparam int unsigned BLANK_DEPTH = 16;
  localparam int unsigned EST_W = 30;
  localparam int unsigned Z_W = 18;
  localparam int unsigned NOTCHES = 2;

  ctrl_t ctrl;
  logic [31:0] if_word;
  logic [LEN_W-1:0] stat_len;
  logic [LEN_W-1:0] sat_limit;
  logic stat_restart;
  clean_ctrl_t clean_ctrl;
  clean_ctrl_t clean_next;
  logic clean_now;
  logic blank_now;
  logic [NOTCHES-1:0] notch_enable;
  clean_cfg_t clean_cfg;

  logic aligned_valid;
  logic [3:0] aligned_i;
  logic [3:0] aligned_q;
  logic evt_early;
  logic evt_stale;
  logic evt_underrun;
  logic [31:0] early_count;
  logic [31:0] stale_count;
  logic [31:0] underrun_count;

  logic y_valid;
  logic signed [Y_W-1:0] y_i;
  logic signed [Y_W-1:0] y_q;
  logic signed [DC_W-1:0] dc_i;
  logic signed [DC_W-1:0] dc_q;
  logic y_saturated;

  logic clean_valid;
  logic signed [Y_W-1:0] clean_i;
  logic signed [Y_W-1:0] clean_q;
  logic clean_blank;
  logic blank_valid;
  logic signed [Y_W-1:0] blank_i;
  logic signed [Y_W-1:0] blank_q;
  logic blank_flag;
  logic [EST_W-1:0] blank_est;
  logic evt_cap;
  logic [31:0] cap_count;
  logic notch_valid;
  logic signed [Y_W-1:0] notch_i;
  logic signed [Y_W-1:0] notch_q;
  logic notch_blank;
  logic [NOTCHES-1:0][2*Z_W-1:0] notch_zero;
  logic signed [Y_W-1:0] held_i;
  logic signed [Y_W-1:0] held_q;
  logic held_blank;
  logic [4:0] round_shift;
  logic [1:0] snap_delay;

  logic [15:0] stat_seq;
  logic [LEN_W+3:0] stat_mag;
  logic [LEN_W+6:0] stat_pow;
  logic [LEN_W-1:0] stat_sat;
  logic [LEN_W-1:0] stat_blank;
  logic [CODES-1:0][LEN_W-1:0] hist_i;
  logic [CODES-1:0][LEN_W-1:0] hist_q;

  logic [31:0] nco_offset;
  logic [30:0] snap_mag;
  logic [21:0] snap_thresh;

  logic reg_pending;
  logic reg_write;
  logic [REG_ADDR_W-1:0] reg_addr;
  logic [31:0] read_data;
  logic read_hit;
  logic write_hit;

  // alignment to the master tick
  drn_fe_align u_align (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_i         (in_i),
      .in_q         (in_q),
      .master_strobe(master_strobe),
      .strobe       (strobe),
      .aligned_valid(aligned_valid),
      .aligned_i    (aligned_i),
      .aligned_q    (aligned_q),
      .evt_early    (evt_early),
      .evt_stale    (evt_stale),
      .evt_underrun (evt_underrun)
  );

  // dc removal
  drn_fe_dc #(
      .FRAC(FRAC)
  ) u_dc (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (ctrl.dc_enable),
      .shift  (ctrl.dc_shift),
      .x_valid(aligned_valid),
      .x_i    (aligned_i),
      .x_q    (aligned_q),
      .y_valid(y_valid),
      .y_i    (y_i),
      .y_q    (y_q),
      .dc_i   (dc_i),
      .dc_q   (dc_q)
  );

  // full-scale codes, registered alongside the dc-removed sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_saturated <= 1'b0;
    end else if (aligned_valid) begin
      y_saturated <= aligned_i == CODE_MAX || aligned_i == CODE_MIN ||
          aligned_q == CODE_MAX || aligned_q == CODE_MIN;
    end
  end

  // the notches and the blanker output work one sample ahead of the output select, so
  // CLEAN_CTRL taken with sample n governs sample n + 1 and is passed along with it, and every
  // stage of one sample then sees the same settings whenever the register is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_next <= '0;
      clean_now <= 1'b0;
      blank_now <= 1'b0;
      notch_enable <= '0;
    end else begin
      if (aligned_valid) begin
        clean_next <= clean_ctrl;
        clean_now  <= clean_next.clean_enable;
        blank_now  <= clean_next.clean_enable && clean_next.blank_enable;
      end
      if (blank_valid) begin
        notch_enable <= clean_next.clean_enable ? clean_next.notch_enable : '0;
      end
    end
  end

  // pulse blanker
  drn_fe_blank #(
      .Y_W  (Y_W),
      .DEPTH(BLANK_DEPTH)
  ) u_blank (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (blank_now),
      .out_enable (clean_next.clean_enable && clean_next.blank_enable),
      .thresh     (clean_cfg.thresh),
      .est_shift  (clean_cfg.est_shift),
      .slow_shift (clean_cfg.slow_shift),
      .pre        (clean_cfg.pre),
      .post       (clean_cfg.post),
      .cap        (clean_cfg.cap),
      .settle     (clean_cfg.settle),
      .resume     (clean_cfg.resume),
      .clip       (clean_cfg.clip),
      .x_valid    (y_valid),
      .x_i        (y_i),
      .x_q        (y_q),
      .x_saturated(y_saturated),
      .out_valid  (blank_valid),
      .out_i      (blank_i),
      .out_q      (blank_q),
      .out_blank  (blank_flag),
      .estimate   (blank_est),
      .evt_cap    (evt_cap)
  );

  assign evt_blank_cap = evt_cap;

  // adaptive notches
  drn_fe_notch #(
      .Y_W(Y_W)
  ) u_notch (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (notch_enable),
      .pole_shift(clean_cfg.pole_shift),
      .step_shift(clean_cfg.step_shift),
      .x_valid   (blank_valid),
      .x_i       (blank_i),
      .x_q       (blank_q),
      .x_blank   (blank_flag),
      .y_valid   (notch_valid),
      .y_i       (notch_i),
      .y_q       (notch_q),
      .y_blank   (notch_blank),
      .zero      (notch_zero)
  );

  // the cleaned sample is taken one cycle before the next dc-removed sample, after the
  // notches have finished, so the path delay is a whole number of samples at any period
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_i <= '0;
      held_q <= '0;
      held_blank <= 1'b0;
    end else if (aligned_valid) begin
      held_i <= notch_i;
      held_q <= notch_q;
      held_blank <= notch_blank;
    end
  end

  assign clean_valid = y_valid;
  assign clean_i = clean_now ? held_i : y_i;
  assign clean_q = clean_now ? held_q : y_q;
  assign clean_blank = clean_now && held_blank;

  // requantization for the correlators
  // rounding half up as floor((floor(e / 2^(k - 1)) + 1) / 2), which keeps the add short
  function automatic logic [3:0] requantize(logic signed [Y_W-1:0] value, logic [4:0] shift);
    logic signed [Y_W-1:0] halved;
    logic signed [Y_W-1:0] rounded;
    logic [3:0] result;
    halved  = value >>> (shift - 1'b1);
    rounded = (halved + Y_W'(1)) >>> 1;
    if (rounded > Y_W'(OUT_MAX)) begin
      result = OUT_MAX;
    end else if (rounded < -Y_W'(OUT_MAX)) begin
      result = -OUT_MAX;
    end else begin
      result = 4'(rounded);
    end
    return result;
  endfunction

  assign round_shift = 5'(FRAC) - 5'(ctrl.req_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid <= 1'b0;
      sample <= '0;
    end else begin
      sample_valid <= clean_valid;
      if (clean_valid) begin
        sample <= '{
            i: requantize(clean_i, round_shift),
            q: requantize(clean_q, round_shift),
            blank: clean_blank
        };
      end
    end
  end

  // statistics
  drn_fe_stats #(
      .LEN_W(LEN_W)
  ) u_stats (
      .clk        (clk),
      .rst_n      (rst_n),
      .window_len (stat_len),
      .sat_limit  (sat_limit),
      .restart    (stat_restart),
      .x_valid    (aligned_valid),
      .x_i        (aligned_i),
      .x_q        (aligned_q),
      .blank      (sample.blank),
      .seq        (stat_seq),
      .mag_sum    (stat_mag),
      .pow_sum    (stat_pow),
      .sat_count  (stat_sat),
      .blank_count(stat_blank),
      .hist_i     (hist_i),
      .hist_q     (hist_q),
      .evt_sat    (evt_sat)
  );

  // the snapshot path starts two cycles after sample_valid, after the tick, so a capture
  // start issued on the tick applies to the sample of that tick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_delay <= '0;
    end else begin
      snap_delay <= {snap_delay[0], sample_valid};
    end
  end

  drn_fe_snap #(
      .Y_W(Y_W)
  ) u_snap (
      .clk           (clk),
      .rst_n         (rst_n),
      .if_word       (if_word),
      .restart       (cap_ctl.start && cap_ctl.input_sel == INPUT_W'(INDEX)),
      .restart_offset(cap_ctl.nco_offset),
      .x_valid       (snap_delay[1]),
      .y_i           (clean_i),
      .y_q           (clean_q),
      .snap_valid    (snap_valid),
      .snap_sample   (snap_sample),
      .offset        (nco_offset),
      .magnitude     (snap_mag),
      .threshold     (snap_thresh)
  );

  // error counters, cleared by a write that keeps an event of the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_count <= '0;
      stale_count <= '0;
      underrun_count <= '0;
      cap_count <= '0;
    end else begin
      if (write_hit && reg_addr == REG_EARLY) begin
        early_count <= 32'(evt_early);
      end else begin
        early_count <= early_count + 32'(evt_early);
      end
      if (write_hit && reg_addr == REG_STALE) begin
        stale_count <= 32'(evt_stale);
      end else begin
        stale_count <= stale_count + 32'(evt_stale);
      end
      if (write_hit && reg_addr == REG_UNDERRUN) begin
        underrun_count <= 32'(evt_underrun);
      end else begin
        underrun_count <= underrun_count + 32'(evt_underrun);
      end
      if (write_hit && reg_addr == REG_BLANK_CAPS) begin
        cap_count <= 32'(evt_cap);
      end else begin
        cap_count <= cap_count + 32'(evt_cap);
      end
    end
  end

  // register access
  assign reg_pending = reg_req.valid && !reg_rsp.ready;
  assign reg_write = reg_req.write;
  assign reg_addr = {reg_req.addr[REG_ADDR_W-1:2], 2'b00};

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    write_hit = 1'b0;
    unique case (reg_addr)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_CTRL: begin
        read_data = {21'd0, ctrl.req_shift, ctrl.dc_shift, 3'd0, ctrl.dc_enable};
        write_hit = 1'b1;
      end
      REG_IF_WORD: begin
        read_data = if_word;
        write_hit = 1'b1;
      end
      REG_STAT_LEN: begin
        read_data = 32'(stat_len);
        write_hit = 1'b1;
      end
      REG_SAT_LIMIT: begin
        read_data = 32'(sat_limit);
        write_hit = 1'b1;
      end
      REG_NCO_OFFSET: read_data = nco_offset;
      REG_EARLY: begin
        read_data = early_count;
        write_hit = 1'b1;
      end
      REG_STALE: begin
        read_data = stale_count;
        write_hit = 1'b1;
      end
      REG_UNDERRUN: begin
        read_data = underrun_count;
        write_hit = 1'b1;
      end
      REG_DC_I: read_data = 32'(dc_i);
      REG_DC_Q: read_data = 32'(dc_q);
      REG_SNAP_MAG: read_data = 32'(snap_mag);
      REG_SNAP_THRESH: read_data = 32'(snap_thresh);
      REG_STAT_SEQ: read_data = 32'(stat_seq);
      REG_STAT_MAG: read_data = 32'(stat_mag);
      REG_STAT_POW: read_data = 32'(stat_pow);
      REG_STAT_SAT: read_data = 32'(stat_sat);
      REG_STAT_BLANK: read_data = 32'(stat_blank);
      REG_CLEAN_CTRL: begin
        read_data = 32'(clean_ctrl);
        write_hit = 1'b1;
      end
      REG_BLANK_THRESH: begin
        read_data = 32'(clean_cfg.thresh);
        write_hit = 1'b1;
      end
      REG_BLANK_SHIFT: begin
        read_data = {19'd0, clean_cfg.slow_shift, 3'd0, clean_cfg.est_shift};
        write_hit = 1'b1;
      end
      REG_BLANK_WINDOW: begin
        read_data = {16'd0, clean_cfg.post, 4'd0, clean_cfg.pre};
        write_hit = 1'b1;
      end
      REG_BLANK_CAP: begin
        read_data = 32'(clean_cfg.cap);
        write_hit = 1'b1;
      end
      REG_BLANK_SETTLE: begin
        read_data = 32'(clean_cfg.settle);
        write_hit = 1'b1;
      end
      REG_BLANK_RESUME: begin
        read_data = 32'(clean_cfg.resume);
        write_hit = 1'b1;
      end
      REG_BLANK_CLIP: begin
        read_data = 32'(clean_cfg.clip);
        write_hit = 1'b1;
      end
      REG_BLANK_EST: read_data = 32'(blank_est);
      REG_BLANK_CAPS: begin
        read_data = cap_count;
        write_hit = 1'b1;
      end
      REG_NOTCH_CFG: begin
        read_data = {19'd0, clean_cfg.step_shift, 4'd0, clean_cfg.pole_shift};
        write_hit = 1'b1;
      end
      REG_NOTCH0_ZI: read_data = 32'($signed(notch_zero[0][2*Z_W-1:Z_W]));
      REG_NOTCH0_ZQ: read_data = 32'($signed(notch_zero[0][Z_W-1:0]));
      REG_NOTCH1_ZI: read_data = 32'($signed(notch_zero[1][2*Z_W-1:Z_W]));
      REG_NOTCH1_ZQ: read_data = 32'($signed(notch_zero[1][Z_W-1:0]));
      default: begin
        if (reg_addr[REG_ADDR_W-1:6] == REG_HIST_I[REG_ADDR_W-1:6]) begin
          read_data = 32'(hist_i[reg_addr[5:2]]);
        end else if (reg_addr[REG_ADDR_W-1:6] == REG_HIST_Q[REG_ADDR_W-1:6]) begin
          read_data = 32'(hist_q[reg_addr[5:2]]);
        end else begin
          read_hit = 1'b0;
        end
      end
    endcase
    write_hit = write_hit && reg_pending && reg_write;
  end

  // writable registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= CTRL_RESET;
      if_word <= '0;
      stat_len <= LEN_W'(SAMPLES_PER_MS);
      sat_limit <= '1;
      stat_restart <= 1'b0;
      clean_ctrl <= '0;
      clean_cfg <= CLEAN_CFG_RESET;
    end else begin
      stat_restart <= 1'b0;
      if (write_hit) begin
        unique case (reg_addr)
          REG_CTRL: begin
            ctrl.dc_enable <= reg_req.wdata[0];
            ctrl.dc_shift  <= reg_req.wdata[7:4];
            ctrl.req_shift <= reg_req.wdata[10:8];
          end
          REG_IF_WORD: if_word <= reg_req.wdata;
          REG_STAT_LEN: begin
            stat_len <= reg_req.wdata[LEN_W-1:0];
            stat_restart <= 1'b1;
          end
          REG_SAT_LIMIT: sat_limit <= reg_req.wdata[LEN_W-1:0];
          REG_CLEAN_CTRL: clean_ctrl <= reg_req.wdata[3:0];
          REG_BLANK_THRESH: clean_cfg.thresh <= reg_req.wdata[7:0];
          REG_BLANK_SHIFT: begin
            clean_cfg.est_shift  <= reg_req.wdata[4:0];
            clean_cfg.slow_shift <= reg_req.wdata[12:8];
          end
          REG_BLANK_WINDOW: begin
            clean_cfg.pre  <= reg_req.wdata[3:0];
            clean_cfg.post <= reg_req.wdata[15:8];
          end
          REG_BLANK_CAP: clean_cfg.cap <= reg_req.wdata[15:0];
          REG_BLANK_SETTLE: clean_cfg.settle <= reg_req.wdata[15:0];
          REG_BLANK_RESUME: clean_cfg.resume <= reg_req.wdata[15:0];
          REG_BLANK_CLIP: clean_cfg.clip <= reg_req.wdata[7:0];
          REG_NOTCH_CFG: begin
            clean_cfg.pole_shift <= reg_req.wdata[3:0];
            clean_cfg.step_shift <= reg_req.wdata[12:8];
          end
          default: ;
        endcase
      end
    end
  end

  // one response per request, one cycle after it is seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp  <= '0;
      if_write <= 1'b0;
    end else begin
      if_write <= write_hit && reg_addr == REG_IF_WORD;
      reg_rsp.ready <= reg_pending;
      reg_rsp.error <= reg_pending && (reg_write ? !write_hit : !read_hit);
      reg_rsp.rdata <= (reg_pending && !reg_write && read_hit) ? read_data : '0;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |=> !reg_rsp.ready)
  else $error("drn_fe: response held");
  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |-> $past(reg_req.valid))
  else $error("drn_fe: response without a request");
  a_sample_once_per_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_valid |=> !sample_valid [* SAMPLE_PERIOD - 1])
  else $error("drn_fe: two samples in one period");
  a_sample_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !sample_valid |-> $stable(sample))
  else $error("drn_fe: sample changed inside its period");
  a_sample_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      master_strobe |-> ##(SAMPLE_PERIOD + 3) sample_valid)
  else $error("drn_fe: sample_valid off its fixed latency");
  a_clean_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) y_valid |-> ##7 notch_valid)
  else $error("drn_fe: notch result later than the next sample");
  a_clean_per_sample :
  assert property (@(posedge clk) disable iff (!rst_n) !aligned_valid |=> $stable(
      clean_next
  ) && $stable(
      clean_now
  ) && $stable(
      blank_now
  ))
  else $error("drn_fe: cleaning settings changed between samples");
  a_notch_per_sample :
  assert property (@(posedge clk) disable iff (!rst_n) !blank_valid |=> $stable(notch_enable))
  else $error("drn_fe: notch enable changed inside a sample");
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req.valid && !reg_rsp.ready |=> reg_req.valid && $stable(
      reg_req
  ))
  else $error("drn_fe: register request dropped before its response");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
