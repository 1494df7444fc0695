module drn_trk_handover
  import drn_pkg::*;
  import drn_trk_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic          [        31:0] code_nominal,
    input  logic          [MARGIN_W-1:0] margin,
    input  logic          [         1:0] spacing,
    input  logic          [        31:0] if_word,
    input  logic          [ COUNT_W-1:0] now,
    input  logic                         start,
    // verilator lint_off UNUSEDSIGNAL
    // peak metrics, age and assignment fields are not needed for the start time
    input  drn_handover_t                handover,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         too_old,
    output logic          [ COUNT_W-1:0] start_count,
    output logic          [        31:0] code_fraction,
    output logic          [        31:0] carrier_word,
    output logic          [        31:0] code_word,
    output logic signed   [  FREQ_W-1:0] start_freq,
    output logic                         done
);

  typedef enum logic [3:0] {
    H_IDLE,
    H_COUNTS_LOW,
    H_COUNTS_HIGH,
    H_MARGIN,
    H_TARGET,
    H_PERIOD,
    H_STEP_LOW,
    H_STEP_HIGH,
    H_START_LOW,
    H_START_HIGH,
    H_FRACTION_WAIT,
    H_FRACTION
  } step_e;

  localparam int unsigned PERIOD_INT_W = 17;
  localparam logic [PERIOD_INT_W-1:0] PERIOD_SAMPLES = PERIOD_INT_W'(SAMPLES_PER_MS);
  localparam logic signed [31:0] DOPPLER_MAX = (32'sd1 <<< (DOPPLER_W - 1)) - 1;
  localparam logic signed [PRODUCT_W-1:0] HALF_PERIOD_LSB = 48'sd128;
  localparam logic signed [PRODUCT_W-1:0] HALF_AID_LSB = 48'sd2097152;
  // the epoch lies between the named sample and the one before it, so the count starts at its middle
  localparam logic [31:0] HALF_SAMPLE = 32'h8000_0000;

  step_e step;
  logic [1:0] wait_count;
  logic [COUNT_W-1:0] capture_count;
  logic [31:0] if_word_q;
  logic signed [31:0] doppler_in;
  logic signed [DOPPLER_W-1:0] doppler;
  logic signed [31:0] epoch_offset;
  logic [31:0] age_low;
  logic age_borrow;
  logic [31:0] age_high;
  logic [31:0] epoch_low;
  logic epoch_carry;
  logic [31:0] epoch_high;
  logic [31:0] base_low;
  logic base_borrow;
  logic [31:0] base_high;
  logic signed [31:0] reach;
  logic signed [31:0] acc_int;
  logic [31:0] acc_frac;
  logic acc_carry;
  logic frac_nonzero;
  logic [OPERAND_W-1:0] frac_operand;
  logic [PERIOD_INT_W-1:0] period_int;
  logic [31:0] period_frac;
  // the prompt trails the generator by the spacing, so the start leads the epoch by it
  logic [1:0] lead;
  logic start_carry;

  assign lead = (spacing == '0) ? 2'd1 : spacing;

  logic signed [OPERAND_W-1:0] mult_a;
  logic signed [OPERAND_W-1:0] mult_b;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [PRODUCT_W-1:0] period_adjust;
  logic signed [PRODUCT_W-1:0] aid;

  function automatic logic signed [DOPPLER_W-1:0] saturate_doppler(logic signed [31:0] value);
    logic signed [DOPPLER_W-1:0] result;
    if (value > DOPPLER_MAX) begin
      result = DOPPLER_W'(DOPPLER_MAX);
    end else if (value < -DOPPLER_MAX - 1) begin
      result = DOPPLER_W'(-DOPPLER_MAX - 1);
    end else begin
      result = DOPPLER_W'(value);
    end
    return result;
  endfunction

  // three products per handover on a multiplier of its own
  drn_mult #(
      .A_W   (OPERAND_W),
      .B_W   (OPERAND_W),
      .SIGNED(1'b1)
  ) u_mult (
      .clk(clk),
      .a  (mult_a),
      .b  (mult_b),
      .p  (product)
  );

  always_comb begin
    mult_a = doppler;
    mult_b = PERIOD_DOPPLER;
    case (step)
      H_COUNTS_HIGH: mult_b = OPERAND_W'(AID_MANT);
      H_START_HIGH, H_FRACTION_WAIT, H_FRACTION: begin
        mult_a = frac_operand;
        mult_b = OPERAND_W'(code_word >> 9);
      end
      default: ;
    endcase
  end

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= H_IDLE;
      wait_count <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (step)
        H_IDLE: begin
          if (start) begin
            step <= H_COUNTS_LOW;
          end
        end
        H_COUNTS_LOW: step <= H_COUNTS_HIGH;
        H_COUNTS_HIGH: step <= H_MARGIN;
        H_MARGIN: step <= H_TARGET;
        H_TARGET: step <= H_PERIOD;
        H_PERIOD: step <= H_STEP_LOW;
        H_STEP_LOW: begin
          if (too_old) begin
            step <= H_IDLE;
            done <= 1'b1;
          end else if (acc_int >= reach) begin
            step <= H_START_LOW;
          end else begin
            step <= H_STEP_HIGH;
          end
        end
        H_STEP_HIGH: step <= H_STEP_LOW;
        H_START_LOW: step <= H_START_HIGH;
        H_START_HIGH: begin
          step <= H_FRACTION_WAIT;
          wait_count <= '0;
        end
        H_FRACTION_WAIT: begin
          wait_count <= wait_count + 1'b1;
          if (wait_count == 2'd1) begin
            step <= H_FRACTION;
          end
        end
        H_FRACTION: begin
          step <= H_IDLE;
          done <= 1'b1;
        end
        default: step <= H_IDLE;
      endcase
    end
  end

  // datapath
  always_ff @(posedge clk) begin
    case (step)
      H_IDLE: begin
        if (start) begin
          capture_count <= handover.capture_count;
          epoch_offset <= (32'(handover.code_phase) << 1) + 32'(handover.code_phase) +
              32'(handover.code_fine) + 32'(SNAP_GROUP_DELAY);
          doppler_in <= handover.doppler;
          doppler <= saturate_doppler(handover.doppler);
          if_word_q <= if_word;
        end
      end

      // age and first epoch
      H_COUNTS_LOW: begin
        {age_borrow, age_low} <= {1'b0, now[31:0]} - {1'b0, capture_count[31:0]};
        {epoch_carry, epoch_low} <= {1'b0, capture_count[31:0]} + {1'b0, epoch_offset};
        start_freq <= FREQ_W'(doppler) <<< FREQ_FRAC;
        carrier_word <= if_word_q + doppler_in;
      end

      // the borrow enters as the low bit, so the high word is one subtraction
      H_COUNTS_HIGH: begin
        age_high <= 32'(({now[COUNT_W-1:32], 1'b0} - {capture_count[COUNT_W-1:32], age_borrow}) >> 1);
        epoch_high <= capture_count[COUNT_W-1:32] + 32'(epoch_carry);
      end

      // products appear two cycles after their operands, rounded here
      H_MARGIN: begin
        too_old <= age_high != '0 || age_low[31:AGE_LIMIT_W] != '0;
        reach <= age_low + 32'(margin);
        period_adjust <= product + HALF_PERIOD_LSB;
        {base_borrow, base_low} <= {1'b0, epoch_low} - 33'(lead);
      end

      H_TARGET: begin
        reach <= reach - epoch_offset;
        aid <= product + HALF_AID_LSB;
        base_high <= epoch_high - 32'(base_borrow);
      end

      H_PERIOD: begin
        {period_int, period_frac} <= {PERIOD_SAMPLES, 32'd0} -
            (PERIOD_INT_W + 32)'(period_adjust >>> 8);
        code_word <= code_nominal + 32'(aid >>> AID_SHIFT);
        acc_int <= '1;
        acc_frac <= HALF_SAMPLE;
        frac_nonzero <= 1'b1;
      end

      // one code period per two cycles until the target is reached
      H_STEP_LOW: begin
        if (acc_int < reach) begin
          {acc_carry, acc_frac} <= {1'b0, acc_frac} + {1'b0, period_frac};
        end
      end

      // the last step that runs the accumulator leaves acc_frac as it is here
      H_STEP_HIGH: begin
        acc_int <= acc_int + 32'(period_int) + 32'(acc_carry);
        frac_nonzero <= acc_frac != '0;
      end

      // s = E0 - spacing, so the start is one addition with the fraction as carry in
      H_START_LOW: begin
        {start_carry, start_count[31:0]} <= {1'b0, base_low} + {1'b0, acc_int} + 33'(frac_nonzero);
        frac_operand <= OPERAND_W'((33'h1_0000_0000 - 33'(acc_frac)) >> 9);
      end

      H_START_HIGH: begin
        // acc_int is -1 when no period was added, so its sign extends into the high word
        start_count[COUNT_W-1:32] <= base_high + {32{acc_int[31]}} + 32'(start_carry);
      end

      H_FRACTION: begin
        code_fraction <= frac_nonzero ? 32'(product >>> 14) : '0;
      end

      default: ;
    endcase
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> step == H_IDLE)
  else $error("drn_trk_handover: start while busy");
`endif

endmodule
