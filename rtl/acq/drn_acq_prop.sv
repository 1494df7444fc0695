module drn_acq_prop
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    parameter int unsigned MUL_W = 34,
    localparam int unsigned LANES = Cfg.num_lanes
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      cancel,
    input  logic        [COUNT_W-1:0] capture_count,
    input  logic        [COUNT_W-1:0] from_count,
    input  logic        [       31:0] freq,
    input  logic        [PHASE_W-1:0] phase,
    output logic                      mul_load,
    output logic signed [  MUL_W-1:0] mul_a,
    output logic signed [  MUL_W-1:0] mul_b,
    input  logic                      mul_ready,
    input  logic signed [2*MUL_W-1:0] product,
    output logic                      first,
    output logic                      done,
    output logic                      too_old,
    output logic        [PHASE_W-1:0] tau0
);

  localparam logic [PHASE_W-1:0] PHASES = PHASE_W'(HALF_CHIP_PHASES);
  localparam logic [19:0] DRIFT_FACTOR = 20'd853_079;
  localparam logic [15:0] THIRD_FACTOR = 16'd43_691;
  localparam int unsigned MOD_STEPS = 18;
  localparam int unsigned RED_W = 36;
  localparam logic [RED_W-1:0] MOD_OFFSET = RED_W'(64'(PHASE_COUNTS) << (MOD_STEPS - 1));

  typedef enum logic [3:0] {
    P_IDLE,
    P_DT,
    P_DT_HIGH,
    P_RATE,
    P_DRIFT,
    P_ROUND,
    P_SUM,
    P_DRIFT_SUB,
    P_WRAP,
    P_MOD,
    P_THIRD,
    P_START
  } prop_state_e;

  prop_state_e state;
  logic [31:0] dt_low;
  logic dt_borrow;
  logic signed [31:0] rate;
  logic signed [31:0] drift_half;
  logic signed [RED_W-1:0] reduce;
  logic [4:0] mod_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= P_IDLE;
      dt_low <= '0;
      dt_borrow <= 1'b0;
      too_old <= 1'b0;
      rate <= '0;
      drift_half <= '0;
      reduce <= '0;
      mod_step <= '0;
    end else begin
      case (state)
        P_IDLE: begin
          if (start) begin
            state <= P_DT;
          end
        end

        P_DT: begin
          {dt_borrow, dt_low} <= {1'b0, capture_count[31:0]} - {1'b0, from_count[31:0]};
          state <= cancel ? P_IDLE : P_DT_HIGH;
        end

        P_DT_HIGH: begin
          too_old <= capture_count[63:32] != from_count[63:32] + 32'(dt_borrow);
          state   <= P_RATE;
        end

        P_RATE: begin
          if (mul_ready) begin
            rate  <= 32'(product >>> 20);
            state <= P_DRIFT;
          end
        end

        P_DRIFT: state <= P_ROUND;

        P_ROUND: begin
          if (mul_ready) begin
            drift_half <= 32'(product >>> 35);
            reduce <= RED_W'(phase) + RED_W'({phase, 1'b0});
            state <= P_SUM;
          end
        end

        // e = 3 tau - dt - drift, lifted by 61380 x 2^17 so that it is positive
        P_SUM: begin
          drift_half <= (drift_half + 32'sd1) >>> 1;
          reduce <= reduce - RED_W'(dt_low);
          state <= P_DRIFT_SUB;
        end

        P_DRIFT_SUB: begin
          reduce <= reduce - RED_W'(drift_half);
          state  <= P_WRAP;
        end

        P_WRAP: begin
          reduce <= reduce + MOD_OFFSET;
          mod_step <= 5'(MOD_STEPS - 1);
          state <= P_MOD;
        end

        P_MOD: begin
          if (reduce >= (RED_W'(PHASE_COUNTS) << mod_step)) begin
            reduce <= reduce - (RED_W'(PHASE_COUNTS) << mod_step);
          end
          if (mod_step == '0) begin
            state <= P_THIRD;
          end else begin
            mod_step <= mod_step - 1'b1;
          end
        end

        P_THIRD: state <= P_START;

        P_START: begin
          if (mul_ready) begin
            state <= P_IDLE;
          end
        end

        default: state <= P_IDLE;
      endcase
    end
  end

  // multiplier operands
  always_comb begin
    mul_load = 1'b0;
    mul_a = '0;
    mul_b = '0;
    case (state)
      P_DT: begin
        mul_load = 1'b1;
        mul_a = MUL_W'(signed'(clamp24(freq)));
        mul_b = MUL_W'(DRIFT_FACTOR);
      end
      P_DRIFT: begin
        mul_load = 1'b1;
        mul_a = MUL_W'({1'b0, dt_low});
        mul_b = MUL_W'(rate);
      end
      P_THIRD: begin
        mul_load = 1'b1;
        mul_a = MUL_W'(reduce + 1'b1);
        mul_b = MUL_W'(THIRD_FACTOR);
      end
      default: ;
    endcase
  end

  assign first = state == P_DT;
  assign done  = state == P_START && mul_ready;
  assign tau0  = start_of(PHASE_W'(product >>> 17));

  function automatic logic signed [23:0] clamp24(logic [31:0] value);
    logic signed [23:0] result;
    if ($signed(value) > 32'sd8_388_607) begin
      result = 24'sd8_388_607;
    end else if ($signed(value) < -32'sd8_388_608) begin
      result = -24'sd8_388_608;
    end else begin
      result = 24'(value);
    end
    return result;
  endfunction

  // pass start tau' - L/2 modulo 20460, with tau' = 20460 taken as 0
  function automatic logic [PHASE_W-1:0] start_of(logic [PHASE_W-1:0] value);
    logic [PHASE_W-1:0] wrapped;
    wrapped = (value >= PHASES) ? value - PHASES : value;
    return (wrapped >= PHASE_W'(LANES / 2)) ? wrapped - PHASE_W'(LANES / 2) :
        wrapped + PHASES - PHASE_W'(LANES / 2);
  endfunction

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == P_IDLE)
  else $error("drn_acq_prop: start while a propagation runs");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
