module drn_acq_refine
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    parameter int unsigned MUL_W = 34,
    localparam int unsigned LANE_W = $clog2(Cfg.num_lanes)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic        [LANE_W-1:0] addr,
    input  logic        [ BIN_W-1:0] bin,
    input  logic        [CELL_W-1:0] peak,
    input  logic        [CELL_W-1:0] floor,
    input  logic        [      31:0] freq,
    output logic                     rd_valid,
    output logic        [LANE_W-1:0] rd_addr,
    output logic        [ BIN_W-1:0] rd_bin,
    input  logic        [CELL_W-1:0] rd_value,
    output logic                     mul_load,
    output logic signed [ MUL_W-1:0] mul_a,
    output logic signed [ MUL_W-1:0] mul_b,
    input  logic                     mul_ready,
    input  logic        [ MUL_W-1:0] product,
    output logic                     busy,
    output logic                     done,
    output logic        [      31:0] doppler
);

  localparam int unsigned COMPARE_W = 32;
  localparam int unsigned DIFF_SHIFT = 6;

  typedef enum logic [3:0] {
    R_IDLE,
    R_LEFT,
    R_RIGHT,
    R_WAIT,
    R_FLOOR,
    R_DIFF,
    R_QUARTER,
    R_HALF,
    R_FREQ
  } refine_state_e;

  refine_state_e state;
  logic [CELL_W-1:0] left_value;
  logic [CELL_W-1:0] right_value;
  logic [CELL_W-1:0] peak_clear;
  logic [CELL_W-1:0] left_clear;
  logic [CELL_W-1:0] right_clear;
  logic [CELL_W-1:0] diff_size;
  logic diff_up;
  logic [1:0] wait_count;
  logic signed [2:0] step;
  logic [31:0] base;
  logic [COMPARE_W-1:0] diff_scaled;
  logic beyond;

  function automatic logic [CELL_W-1:0] above_floor(logic [CELL_W-1:0] value,
                                                    logic [CELL_W-1:0] level);
    return (value > level) ? value - level : '0;
  endfunction

  assign diff_scaled = COMPARE_W'(diff_size) << DIFF_SHIFT;
  assign beyond = product[MUL_W-1:COMPARE_W] == '0 && diff_scaled > product[COMPARE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= R_IDLE;
      left_value <= '0;
      right_value <= '0;
      peak_clear <= '0;
      left_clear <= '0;
      right_clear <= '0;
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

        R_LEFT: state <= R_RIGHT;

        R_RIGHT: begin
          wait_count <= 2'd2;
          state <= R_WAIT;
        end

        R_WAIT: begin
          wait_count <= wait_count - 1'b1;
          if (wait_count == 2'd2) begin
            left_value <= rd_value;
          end
          if (wait_count == 2'd1) begin
            right_value <= rd_value;
            state <= R_FLOOR;
          end
        end

        // floor removed, clamped at zero
        R_FLOOR: begin
          peak_clear <= above_floor(peak, floor);
          left_clear <= above_floor(left_value, floor);
          right_clear <= above_floor(right_value, floor);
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
          if (mul_ready) begin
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

  // read-back of the neighbours of the winning cell
  assign rd_valid = state == R_LEFT || state == R_RIGHT;
  assign rd_addr = addr;
  assign rd_bin = (state == R_LEFT) ? bin - 1'b1 : bin + 1'b1;

  assign busy = state != R_IDLE;
  assign done = state == R_FREQ && mul_ready;
  assign doppler = base + 32'(product);

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == R_IDLE)
  else $error("drn_acq_refine: start while a refinement runs");
  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> step != -3'sd4)
  else $error("drn_acq_refine: step out of range");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
