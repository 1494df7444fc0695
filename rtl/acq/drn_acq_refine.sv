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
    output logic                     done,
    output logic        [      31:0] doppler
);

  typedef enum logic [2:0] {
    R_IDLE,
    R_LEFT,
    R_RIGHT,
    R_WAIT,
    R_TEST,
    R_FREQ
  } refine_state_e;

  refine_state_e state;
  logic [CELL_W-1:0] left_value;
  logic [CELL_W-1:0] right_value;
  logic [1:0] wait_count;
  logic signed [1:0] quarter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= R_IDLE;
      left_value <= '0;
      right_value <= '0;
      wait_count <= '0;
      quarter <= '0;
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
            state <= R_TEST;
          end
        end

        // a neighbour above 11/32 of the peak moves the estimate a quarter bin its way
        R_TEST: begin
          if (mul_ready) begin
            if (right_value > left_value && MUL_W'({right_value, 5'd0}) > MUL_W'(product)) begin
              quarter <= 2'sd1;
            end else if (left_value > right_value &&
                         MUL_W'({left_value, 5'd0}) > MUL_W'(product)) begin
              quarter <= -2'sd1;
            end else begin
              quarter <= 2'sd0;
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
    end
  end

  // multiplier operands
  always_comb begin
    mul_load = 1'b0;
    mul_a = '0;
    mul_b = '0;
    if (state == R_WAIT && wait_count == 2'd1) begin
      mul_load = 1'b1;
      mul_a = MUL_W'(peak);
      mul_b = MUL_W'(11);
    end else if (state == R_TEST && mul_ready) begin
      mul_load = 1'b1;
      mul_a = MUL_W'(signed'(bin));
      mul_b = MUL_W'(BIN_WORD);
    end
  end

  // read-back of the neighbours of the box peak
  assign rd_valid = state == R_LEFT || state == R_RIGHT;
  assign rd_addr = addr;
  assign rd_bin = (state == R_LEFT) ? bin - 1'b1 : bin + 1'b1;

  assign done = state == R_FREQ && mul_ready;
  assign doppler = freq + 32'(product) + ((quarter == 2'sd1) ? QUARTER_BIN_WORD : '0) -
      ((quarter == -2'sd1) ? QUARTER_BIN_WORD : '0);

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == R_IDLE)
  else $error("drn_acq_refine: start while a refinement runs");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
