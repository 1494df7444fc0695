module drn_acq_refine
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    parameter int unsigned MUL_W = 34,
    localparam int unsigned LANE_W = $clog2(Cfg.num_lanes)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic        [     LANE_W-1:0] addr,
    input  logic                          wrapped,
    input  logic        [      BIN_W-1:0] bin,
    input  logic        [     CELL_W-1:0] peak,
    input  logic        [     CELL_W-1:0] floor,
    input  logic        [           31:0] freq,
    input  logic signed [     RATE_W-1:0] rate,
    input  logic        [    DRIFT_W-1:0] drift,
    input  logic        [            3:0] noncoh,
    output logic                          rd_valid,
    output logic        [     LANE_W-1:0] rd_addr,
    output logic        [      BIN_W-1:0] rd_bin,
    input  logic        [     CELL_W-1:0] rd_value,
    output logic                          mul_load,
    output logic signed [      MUL_W-1:0] mul_a,
    output logic signed [      MUL_W-1:0] mul_b,
    input  logic                          mul_ready,
    input  logic        [      MUL_W-1:0] product,
    output logic                          busy,
    output logic                          done,
    output logic        [           31:0] doppler,
    output logic signed [CODE_FINE_W-1:0] code_fine
);

  localparam int unsigned COMPARE_W = 32;
  localparam int unsigned DIFF_SHIFT = 6;
  localparam int unsigned CODE_STAGES = 3;
  localparam logic signed [CODE_FINE_W-1:0] CODE_ONE = 1;
  localparam logic signed [CODE_FINE_W-1:0] CODE_TWO = 2;
  localparam int unsigned HALF_STEP_W = 4;
  localparam int unsigned SLOPE_W = RATE_W + DRIFT_W + 1;
  localparam int unsigned SUM_W = 52;
  localparam int unsigned SHIFT_SUM_W = 6;
  localparam int unsigned SHIFT_TOP_W = SUM_W - 35;

  typedef enum logic [2:0] {
    D_IDLE,
    D_PRODUCT,
    D_WINDOWS,
    D_REMAINDER,
    D_TRIPLE,
    D_SUM,
    D_ROUND,
    D_SETTLED
  } drift_state_e;

  typedef enum logic [3:0] {
    R_IDLE,
    R_LEFT,
    R_RIGHT,
    R_EARLY,
    R_LATE,
    R_WAIT,
    R_FLOOR,
    R_DIFF,
    R_QUARTER,
    R_HALF,
    R_FREQ
  } refine_state_e;

  refine_state_e state;
  logic [CELL_W-1:0] peak_q;
  logic [CELL_W-1:0] floor_q;
  logic [CELL_W-1:0] left_value;
  logic [CELL_W-1:0] right_value;
  logic [CELL_W-1:0] early_value;
  logic [CELL_W-1:0] late_value;
  logic [CELL_W-1:0] peak_clear;
  logic [CELL_W-1:0] left_clear;
  logic [CELL_W-1:0] right_clear;
  logic [CELL_W-1:0] early_clear;
  logic [CELL_W-1:0] late_clear;
  logic [CELL_W-1:0] diff_size;
  logic diff_up;
  logic [1:0] wait_count;
  logic signed [2:0] step;
  logic [31:0] base;
  logic [COMPARE_W-1:0] diff_scaled;
  logic beyond;

  // code-phase step
  logic early_inside;
  logic late_inside;
  logic [CODE_STAGES-1:0] code_stage;
  logic [CELL_W-1:0] code_diff;
  logic code_up;
  logic [COMPARE_W-1:0] code_scaled;
  logic [COMPARE_W-1:0] limit_1;
  logic [COMPARE_W-1:0] limit_2;
  logic [COMPARE_W-1:0] limit_3;
  logic [COMPARE_W-1:0] limit_4;
  logic [COMPARE_W-1:0] part_2;
  logic [COMPARE_W-1:0] part_3;
  logic [COMPARE_W-1:0] part_3_low;
  logic [COMPARE_W-1:0] part_4;
  logic [3:0] beyond_limits;
  logic [2:0] half_count;
  logic code_ready;
  logic signed [HALF_STEP_W-1:0] half_step;

  // drift correction
  drift_state_e drift_state;
  logic [1:0] slope_wait;
  logic [SLOPE_W-1:0] slope;
  logic [3:0] window;
  logic signed [SUM_W-1:0] drift_now;
  logic signed [SUM_W-1:0] drift_extra;
  logic wrapped_q;
  logic signed [SUM_W-1:0] drift_total;
  logic signed [SHIFT_SUM_W-1:0] shift_sum;
  logic signed [SUM_W-1:0] remainder;
  logic signed [SUM_W-1:0] remainder_3;
  logic signed [SUM_W-1:0] unit;
  logic signed [SUM_W-1:0] unit_3;
  logic signed [SUM_W-1:0] step_size;
  logic signed [SUM_W-1:0] fine_total;
  logic signed [CODE_FINE_W-1:0] fine_rounded;

  // one subtraction, whose borrow clamps the result
  function automatic logic [CELL_W-1:0] above_floor(logic [CELL_W-1:0] value,
                                                    logic [CELL_W-1:0] level);
    logic [CELL_W:0] difference;
    difference = {1'b0, value} - {1'b0, level};
    return difference[CELL_W] ? '0 : difference[CELL_W-1:0];
  endfunction

  assign diff_scaled = COMPARE_W'(diff_size) << DIFF_SHIFT;
  assign beyond = product[MUL_W-1:COMPARE_W] == '0 && diff_scaled > product[COMPARE_W-1:0];

  // neighbours in code phase, a missing one reads as the floor
  assign early_inside = addr != '0;
  assign late_inside = addr != '1;
  assign code_scaled = COMPARE_W'(code_diff) << DIFF_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= R_IDLE;
      peak_q <= '0;
      floor_q <= '0;
      left_value <= '0;
      right_value <= '0;
      early_value <= '0;
      late_value <= '0;
      peak_clear <= '0;
      left_clear <= '0;
      right_clear <= '0;
      early_clear <= '0;
      late_clear <= '0;
      diff_size <= '0;
      diff_up <= 1'b0;
      wait_count <= '0;
      step <= '0;
      base <= '0;
    end else begin
      case (state)
        R_IDLE: begin
          if (start) begin
            state <= R_LEFT;
          end
        end

        // the winning cell is held here, which keeps the selection of the dwell off the floor step
        R_LEFT: begin
          peak_q  <= peak;
          floor_q <= floor;
          state   <= R_RIGHT;
        end

        R_RIGHT: state <= R_EARLY;

        // each read returns two cycles after it is issued
        R_EARLY: begin
          left_value <= rd_value;
          state <= R_LATE;
        end

        R_LATE: begin
          right_value <= rd_value;
          wait_count <= 2'd2;
          state <= R_WAIT;
        end

        R_WAIT: begin
          wait_count <= wait_count - 1'b1;
          if (wait_count == 2'd2) begin
            early_value <= early_inside ? rd_value : floor_q;
          end
          if (wait_count == 2'd1) begin
            late_value <= late_inside ? rd_value : floor_q;
            state <= R_FLOOR;
          end
        end

        // floor removed, clamped at zero
        R_FLOOR: begin
          peak_clear <= above_floor(peak_q, floor_q);
          left_clear <= above_floor(left_value, floor_q);
          right_clear <= above_floor(right_value, floor_q);
          early_clear <= above_floor(early_value, floor_q);
          late_clear <= above_floor(late_value, floor_q);
          state <= R_DIFF;
        end

        R_DIFF: begin
          diff_up <= right_clear > left_clear;
          diff_size <= (right_clear > left_clear) ? right_clear - left_clear :
              left_clear - right_clear;
          step <= '0;
          state <= R_QUARTER;
        end

        // 64 |D| against 13 P', then against 44 P'
        R_QUARTER: begin
          if (mul_ready) begin
            if (beyond) begin
              step  <= diff_up ? 3'sd1 : -3'sd1;
              state <= R_HALF;
            end else begin
              state <= R_FREQ;
            end
          end
        end

        R_HALF: begin
          if (mul_ready) begin
            if (beyond) begin
              step <= diff_up ? 3'sd2 : -3'sd2;
            end
            state <= R_FREQ;
          end
        end

        R_FREQ: begin
          if (mul_ready && drift_state == D_SETTLED) begin
            state <= R_IDLE;
          end
        end

        default: state <= R_IDLE;
      endcase

      // frequency before the bin offset is added
      case (step)
        3'sd1:   base <= freq + QUARTER_BIN_WORD;
        3'sd2:   base <= freq + HALF_BIN_WORD;
        -3'sd1:  base <= freq - QUARTER_BIN_WORD;
        -3'sd2:  base <= freq - HALF_BIN_WORD;
        default: base <= freq;
      endcase
    end
  end

  // code-phase step h in half samples, while the frequency waits for the multiplier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_stage <= '0;
      code_diff <= '0;
      code_up <= 1'b0;
      limit_1 <= '0;
      limit_2 <= '0;
      limit_3 <= '0;
      limit_4 <= '0;
      part_2 <= '0;
      part_3 <= '0;
      part_3_low <= '0;
      part_4 <= '0;
      beyond_limits <= '0;
      code_ready <= 1'b0;
      half_step <= '0;
    end else begin
      code_stage <= {code_stage[CODE_STAGES-2:0], state == R_DIFF};

      if (state == R_DIFF) begin
        code_up <= late_clear > early_clear;
        code_diff <= (late_clear > early_clear) ? late_clear - early_clear :
            early_clear - late_clear;
        // 7 P' here, and 22, 43 and 74 P' over this stage and the next
        limit_1 <= (COMPARE_W'(peak_clear) << 3) - COMPARE_W'(peak_clear);
        part_2 <= (COMPARE_W'(peak_clear) << 4) + (COMPARE_W'(peak_clear) << 2);
        part_3 <= (COMPARE_W'(peak_clear) << 5) + (COMPARE_W'(peak_clear) << 3);
        part_3_low <= (COMPARE_W'(peak_clear) << 1) + COMPARE_W'(peak_clear);
        part_4 <= (COMPARE_W'(peak_clear) << 6) + (COMPARE_W'(peak_clear) << 3);
      end

      if (code_stage[0]) begin
        limit_2 <= part_2 + (COMPARE_W'(peak_clear) << 1);
        limit_3 <= part_3 + part_3_low;
        limit_4 <= part_4 + (COMPARE_W'(peak_clear) << 1);
      end

      if (code_stage[1]) begin
        beyond_limits <= {
          code_scaled > limit_4, code_scaled > limit_3, code_scaled > limit_2, code_scaled > limit_1
        };
      end

      if (state == R_LEFT) begin
        code_ready <= 1'b0;
      end else if (code_stage[2]) begin
        code_ready <= 1'b1;
      end

      if (code_stage[2]) begin
        half_step <= code_up ? HALF_STEP_W'(half_count) : -HALF_STEP_W'(half_count);
      end
    end
  end

  // the limits rise, so the count of limits passed is the step size
  always_comb begin
    half_count = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      half_count = half_count + 3'(beyond_limits[i]);
    end
  end

  // cells peak where the code lay on average over the windows, and Q = N^2 K - 2^37 x (sum of the
  // shifts) is 2^37 times the drift that the shifts leave, with K = R x DRIFT from the table
  // code_fine is h / 2 + 3 Q / (N x 2^37) rounded once, compared in units of N x 2^36
  drn_mult #(
      .A_W(RATE_W),
      .B_W(DRIFT_W + 1)
  ) u_slope (
      .clk(clk),
      .a  (rate),
      .b  ({1'b0, drift}),
      .p  (slope)
  );

  // (x + 2^35) >> 36 from the bits of x from 35 up
  function automatic logic signed [SHIFT_SUM_W-1:0] window_shift(
      logic signed [SHIFT_TOP_W-1:0] top);
    logic signed [SHIFT_TOP_W-1:0] rounded;
    rounded = (top + SHIFT_TOP_W'(1)) >>> 1;
    if (rounded > SHIFT_TOP_W'(2)) begin
      return SHIFT_SUM_W'(2);
    end else if (rounded < -SHIFT_TOP_W'(2)) begin
      return -SHIFT_SUM_W'(2);
    end
    return SHIFT_SUM_W'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_state <= D_IDLE;
      slope_wait <= '0;
      window <= '0;
      drift_now <= '0;
      drift_extra <= '0;
      wrapped_q <= 1'b0;
      drift_total <= '0;
      shift_sum <= '0;
      remainder <= '0;
      remainder_3 <= '0;
      unit <= '0;
      unit_3 <= '0;
      fine_total <= '0;
      fine_rounded <= '0;
    end else begin
      case (drift_state)
        // the rate of the bin is read in the cycle after the bin settles
        D_IDLE: begin
          if (state == R_RIGHT) begin
            wrapped_q   <= wrapped;
            slope_wait  <= 2'd2;
            drift_state <= D_PRODUCT;
          end
        end

        D_PRODUCT: begin
          slope_wait <= slope_wait - 1'b1;
          if (slope_wait == 2'd1) begin
            window <= '0;
            drift_now <= '0;
            drift_extra <= '0;
            drift_total <= '0;
            shift_sum <= '0;
            drift_state <= D_WINDOWS;
          end
        end

        // window w adds (2w + 1) K and its shift, and 2 K more on a wrapped cell
        D_WINDOWS: begin
          drift_now   <= drift_now + SUM_W'($signed(slope));
          drift_total <= drift_total + (drift_now <<< 1) + SUM_W'($signed(slope));
          if (wrapped_q) begin
            drift_extra <= drift_extra + (SUM_W'($signed(slope)) <<< 1);
          end
          shift_sum <= shift_sum + window_shift(drift_now[SUM_W-1:35]);
          window <= window + 1'b1;
          if (window == noncoh - 1'b1) begin
            drift_state <= D_REMAINDER;
          end
        end

        D_REMAINDER: begin
          remainder   <= drift_total + drift_extra - (SUM_W'(shift_sum) <<< 37);
          unit        <= SUM_W'(noncoh) << 36;
          drift_state <= D_TRIPLE;
        end

        D_TRIPLE: begin
          remainder_3 <= remainder + (remainder <<< 1);
          unit_3 <= unit + (unit <<< 1);
          drift_state <= D_SUM;
        end

        // a short pass reaches this state before the code step is known
        D_SUM: begin
          if (code_ready) begin
            fine_total  <= (half_step < 0) ? remainder_3 - step_size : remainder_3 + step_size;
            drift_state <= D_ROUND;
          end
        end

        // rounded half up and limited to two samples
        D_ROUND: begin
          if (fine_total >= unit_3) begin
            fine_rounded <= CODE_TWO;
          end else if (fine_total >= unit) begin
            fine_rounded <= CODE_ONE;
          end else if (fine_total >= -unit) begin
            fine_rounded <= '0;
          end else if (fine_total >= -unit_3) begin
            fine_rounded <= -CODE_ONE;
          end else begin
            fine_rounded <= -CODE_TWO;
          end
          drift_state <= D_SETTLED;
        end

        D_SETTLED: begin
          if (done) begin
            drift_state <= D_IDLE;
          end
        end

        default: drift_state <= D_IDLE;
      endcase
    end
  end

  // multiplier operands
  always_comb begin
    mul_load = 1'b0;
    mul_a = '0;
    mul_b = '0;
    if (state == R_DIFF) begin
      mul_load = 1'b1;
      mul_a = MUL_W'(peak_clear);
      mul_b = MUL_W'(REFINE_QUARTER);
    end else if (state == R_QUARTER && mul_ready && beyond) begin
      mul_load = 1'b1;
      mul_a = MUL_W'(peak_clear);
      mul_b = MUL_W'(REFINE_HALF);
    end else if (mul_ready && ((state == R_QUARTER && !beyond) || state == R_HALF)) begin
      mul_load = 1'b1;
      mul_a = MUL_W'(signed'(bin));
      mul_b = MUL_W'(BIN_WORD);
    end
  end

  // read-back of the neighbours of the winning cell, in frequency and then in code phase
  always_comb begin
    rd_valid = 1'b0;
    rd_addr  = addr;
    rd_bin   = bin;
    case (state)
      R_LEFT: begin
        rd_valid = 1'b1;
        rd_bin   = bin - 1'b1;
      end
      R_RIGHT: begin
        rd_valid = 1'b1;
        rd_bin   = bin + 1'b1;
      end
      R_EARLY: begin
        rd_valid = early_inside;
        rd_addr  = addr - 1'b1;
      end
      R_LATE: begin
        rd_valid = late_inside;
        rd_addr  = addr + 1'b1;
      end
      default: ;
    endcase
  end

  assign busy = state != R_IDLE;
  assign done = state == R_FREQ && mul_ready && drift_state == D_SETTLED;
  assign doppler = base + 32'(product);

  // |h| x N x 2^36
  always_comb begin
    case (half_step < 0 ? -half_step : half_step)
      HALF_STEP_W'(1): step_size = unit;
      HALF_STEP_W'(2): step_size = unit <<< 1;
      HALF_STEP_W'(3): step_size = unit_3;
      HALF_STEP_W'(4): step_size = unit <<< 2;
      default: step_size = '0;
    endcase
  end

  // limited to the -2 to +2 that drn_trk takes
  assign code_fine = fine_rounded;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == R_IDLE)
  else $error("drn_acq_refine: start while a refinement runs");
  a_cell_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {R_RIGHT, R_EARLY, R_LATE, R_WAIT, R_FLOOR} |-> peak == peak_q && floor == floor_q)
  else $error("drn_acq_refine: winning cell changed during the read-back");
  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> step != -3'sd4)
  else $error("drn_acq_refine: step out of range");
  a_code_settled :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> code_stage == '0)
  else $error("drn_acq_refine: code step not settled at done");
  a_code_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_stage[1] |-> limit_1 == COMPARE_W'(peak_clear) * COMPARE_W'(CODE_REFINE_1) &&
      limit_2 == COMPARE_W'(peak_clear) * COMPARE_W'(CODE_REFINE_2) &&
      limit_3 == COMPARE_W'(peak_clear) * COMPARE_W'(CODE_REFINE_3) &&
      limit_4 == COMPARE_W'(peak_clear) * COMPARE_W'(CODE_REFINE_4))
  else $error("drn_acq_refine: code thresholds differ from their constants");
  a_code_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      half_step >= -HALF_STEP_W'(4) && half_step <= HALF_STEP_W'(4))
  else $error("drn_acq_refine: code step out of range");
  a_code_fine_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_fine >= -CODE_TWO && code_fine <= CODE_TWO)
  else $error("drn_acq_refine: code_fine out of range");
  a_drift_settled :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> drift_state == D_IDLE)
  else $error("drn_acq_refine: drift correction still running at start");
  a_noncoh :
  assert property (@(posedge clk) disable iff (!rst_n)
      drift_state == D_WINDOWS |-> noncoh != '0 && window < noncoh)
  else $error("drn_acq_refine: drift correction past the windows of the pass");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
