module drn_time_mod
  import drn_pkg::*;
#(
    localparam int unsigned SUBSECOND_W = $clog2(SAMPLES_PER_SECOND)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          cancel,
    input  logic signed [    COUNT_W-1:0] value,
    output logic                          busy,
    output logic                          done,
    output logic        [SUBSECOND_W-1:0] target
);

  localparam logic [SUBSECOND_W:0] SECOND = (SUBSECOND_W + 1)'(SAMPLES_PER_SECOND);
  // 2^64 mod 61,380,000, removed again from the remainder of a negative value
  localparam logic [SUBSECOND_W-1:0] WRAP = SUBSECOND_W'(50_331_616);
  localparam logic [SUBSECOND_W-1:0] WRAP_COMPLEMENT = SUBSECOND_W'(SAMPLES_PER_SECOND - 50_331_616);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DIVIDE,
    ST_SIGN,
    ST_TARGET
  } state_e;

  state_e state;
  logic [COUNT_W-1:0] bits;
  logic [5:0] step;
  logic negative;
  logic [SUBSECOND_W-1:0] remainder;
  logic [SUBSECOND_W:0] shifted;

  assign shifted = {remainder, bits[COUNT_W-1]};
  // busy covers the done cycle, so it hands over to the armed flag without a gap
  assign busy = state != ST_IDLE || done;

  // restoring remainder of the unsigned pattern, one bit per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      bits <= '0;
      step <= '0;
      negative <= 1'b0;
      remainder <= '0;
      target <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (cancel) begin
        state <= ST_IDLE;
      end else begin
        unique case (state)
          ST_IDLE: begin
            if (start) begin
              state <= ST_DIVIDE;
              bits <= value;
              step <= '0;
              negative <= value < 0;
              remainder <= '0;
            end
          end
          ST_DIVIDE: begin
            remainder <= SUBSECOND_W'((shifted >= SECOND) ? shifted - SECOND : shifted);
            bits <= bits << 1;
            step <= step + 1'b1;
            if (step == 6'd63) begin
              state <= ST_SIGN;
            end
          end
          ST_SIGN: begin
            if (negative) begin
              remainder <= (remainder >= WRAP) ? remainder - WRAP : remainder + WRAP_COMPLEMENT;
            end
            state <= ST_TARGET;
          end
          ST_TARGET: begin
            target <= (remainder == '0) ? '0 : SUBSECOND_W'(SECOND) - remainder;
            done   <= 1'b1;
            state  <= ST_IDLE;
          end
          default: state <= ST_IDLE;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_remainder_range :
  assert property (@(posedge clk) disable iff (!rst_n) remainder < SUBSECOND_W'(SAMPLES_PER_SECOND))
  else $error("drn_time_mod: remainder out of range");
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE)
  else $error("drn_time_mod: start while busy");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
