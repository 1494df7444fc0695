module drn_trk_ops
  import drn_pkg::*;
  import drn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the phase lock threshold is an operand
    input trk_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input trk_gain_set_t gains,
    input trk_step_e step,
    input logic [2:0] issue_index,
    input logic update_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // the channel, generation and time fields belong to the sequencer
    input drn_dump_t dump_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [ACC_W:0] i_second,
    input logic signed [ACC_W:0] q_second,
    input logic signed [ANGLE_W-1:0] freq_error,
    input logic ratio_zero,
    input logic signed [OPERAND_W-1:0] lock_power_scaled,
    input logic signed [LOG_W:0] log_ratio,
    input logic signed [DOPPLER_W-1:0] doppler,
    input trk_gain_t dll_gain,
    input logic fll_on,
    input logic pulling,
    input logic norm_use,
    input logic [ROOT_W-1:0] root,
    output logic signed [WIDE_W-1:0] term[NUM_MULT_TAGS],
    output logic [6:0] cordic_have,
    output logic signed [ANGLE_W-1:0] angle_first,
    output logic signed [ANGLE_W-1:0] angle_second,
    output logic [MAG_W-1:0] mag_early,
    output logic [MAG_W-1:0] mag_late
);

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam logic signed [ANGLE_W-1:0] ANGLE_MAX = {1'b0, {(ANGLE_W - 1) {1'b1}}};

  logic signed [ANGLE_W-1:0] phi;
  logic signed [ANGLE_W-1:0] phi_atan;
  logic signed [RATIO_W-1:0] ratio_norm;
  logic signed [RATIO_W-1:0] ratio;

  // cordic
  logic cordic_valid;
  logic cordic_linear;
  logic cordic_costas;
  logic signed [CORDIC_IN_W-1:0] cordic_x;
  logic signed [CORDIC_IN_W-1:0] cordic_y;
  logic [TAG_W-1:0] cordic_tag;
  logic cordic_out_valid;
  logic [TAG_W-1:0] cordic_out_tag;
  logic signed [ANGLE_W-1:0] cordic_z;
  logic [MAG_W-1:0] cordic_mag;

  // multiplier
  logic signed [OPERAND_W-1:0] mult_a;
  logic signed [OPERAND_W-1:0] mult_b;
  logic mult_issue;
  trk_mult_tag_e mult_tag;
  logic [SHIFT_W-1:0] mult_shift;
  logic [1:0] mult_valid_pipe;
  trk_mult_tag_e mult_tag_pipe[2];
  logic [SHIFT_W-1:0] mult_shift_pipe[2];
  logic signed [PRODUCT_W-1:0] product;


  function automatic wide_t round_shift(logic signed [PRODUCT_W-1:0] value,
                                        logic [SHIFT_W-1:0] shift);
    wide_t x;
    x = WIDE_W'(value);
    if (shift != '0) begin
      x = x + (wide_t'(1) <<< (shift - 1'b1));
    end
    return x >>> shift;
  endfunction

  drn_trk_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cordic_valid),
      .in_linear(cordic_linear),
      .in_costas(cordic_costas),
      .in_x     (cordic_x),
      .in_y     (cordic_y),
      .in_tag   (cordic_tag),
      .out_valid(cordic_out_valid),
      .out_tag  (cordic_out_tag),
      .out_z    (cordic_z),
      .out_mag  (cordic_mag)
  );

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

  // operand selection
  always_comb begin
    cordic_valid = 1'b0;
    cordic_linear = 1'b0;
    cordic_costas = 1'b0;
    cordic_x = '0;
    cordic_y = '0;
    cordic_tag = C_PROMPT;
    mult_issue = 1'b0;
    mult_a = '0;
    mult_b = '0;
    mult_tag = M_IP2;
    mult_shift = '0;

    case (step)
      S_ISSUE: begin
        cordic_valid = 1'b1;
        case (issue_index)
          3'd0: begin
            cordic_costas = 1'b1;
            cordic_x = CORDIC_IN_W'(dump_q.ip);
            cordic_y = CORDIC_IN_W'(dump_q.qp);
            cordic_tag = C_PROMPT;
            mult_issue = 1'b1;
            mult_a = dump_q.ip;
            mult_b = dump_q.ip;
            mult_tag = M_IP2;
          end
          3'd1: begin
            cordic_x = CORDIC_IN_W'(dump_q.ip_half);
            cordic_y = CORDIC_IN_W'(dump_q.qp_half);
            cordic_tag = C_FIRST;
            mult_issue = 1'b1;
            mult_a = dump_q.qp;
            mult_b = dump_q.qp;
            mult_tag = M_QP2;
          end
          3'd2: begin
            cordic_x = CORDIC_IN_W'(i_second);
            cordic_y = CORDIC_IN_W'(q_second);
            cordic_tag = C_SECOND;
            mult_issue = 1'b1;
            mult_a = dump_q.inoise;
            mult_b = dump_q.inoise;
            mult_tag = M_IN2;
          end
          3'd3: begin
            cordic_x = CORDIC_IN_W'(dump_q.ie);
            cordic_y = CORDIC_IN_W'(dump_q.qe);
            cordic_tag = C_EARLY;
            mult_issue = 1'b1;
            mult_a = dump_q.qnoise;
            mult_b = dump_q.qnoise;
            mult_tag = M_QN2;
          end
          default: begin
            cordic_x   = CORDIC_IN_W'(dump_q.il);
            cordic_y   = CORDIC_IN_W'(dump_q.ql);
            cordic_tag = C_LATE;
          end
        endcase
      end
      S_NORM_ISSUE: begin
        cordic_valid = 1'b1;
        cordic_linear = 1'b1;
        cordic_x = CORDIC_IN_W'(root);
        cordic_y = (dump_q.ip < 0) ? -CORDIC_IN_W'(dump_q.qp) : CORDIC_IN_W'(dump_q.qp);
        cordic_tag = C_NORM;
      end
      S_NORM_SCALE: begin
        mult_issue = 1'b1;
        mult_a = OPERAND_W'(ratio_norm);
        mult_b = OPERAND_W'(NORM_SCALE);
        mult_tag = M_NORM;
        mult_shift = NORM_SHIFT;
      end
      S_GAIN_P: begin
        cordic_valid = 1'b1;
        cordic_linear = 1'b1;
        cordic_x = CORDIC_IN_W'((MAG_W + 1)'(mag_early) + (MAG_W + 1)'(mag_late) >> 1);
        cordic_y = CORDIC_IN_W'(($signed({1'b0, mag_early}) - $signed({1'b0, mag_late})) >>> 1);
        cordic_tag = C_RATIO;
        mult_issue = 1'b1;
        mult_a = OPERAND_W'(phi);
        mult_b = OPERAND_W'(gains.pll_p.mant);
        mult_tag = M_PLL_P;
        mult_shift = gains.pll_p.shift;
      end
      S_GAIN_W: begin
        mult_issue = 1'b1;
        mult_a = OPERAND_W'(phi);
        mult_b = OPERAND_W'(gains.pll_w.mant);
        mult_tag = M_PLL_W;
        mult_shift = gains.pll_w.shift;
      end
      S_GAIN_A: begin
        mult_issue = 1'b1;
        mult_a = pulling ? '0 : OPERAND_W'(phi);
        mult_b = OPERAND_W'(gains.pll_a.mant);
        mult_tag = M_PLL_A;
        mult_shift = gains.pll_a.shift;
      end
      S_FLL_W: begin
        mult_issue = 1'b1;
        mult_a = fll_on ? OPERAND_W'(freq_error) : '0;
        mult_b = OPERAND_W'(gains.fll_w.mant);
        mult_tag = M_FLL_W;
        mult_shift = gains.fll_w.shift;
      end
      S_FLL_A: begin
        mult_issue = 1'b1;
        mult_a = fll_on ? OPERAND_W'(freq_error) : '0;
        mult_b = OPERAND_W'(gains.fll_a.mant);
        mult_tag = M_FLL_A;
        mult_shift = gains.fll_a.shift;
      end
      S_LOG_DIFF: begin
        mult_issue = 1'b1;
        mult_a = lock_power_scaled;
        mult_b = OPERAND_W'(cfg.pl_thresh);
        mult_tag = M_PL;
      end
      S_RATE_PLL: begin
        mult_issue = 1'b1;
        mult_a = lock_power_scaled;
        mult_b = OPERAND_W'(cfg.pl_hold);
        mult_tag = M_HOLD;
      end
      S_CN0_MULT: begin
        mult_issue = 1'b1;
        mult_a = OPERAND_W'(log_ratio);
        mult_b = OPERAND_W'(CN0_SCALE);
        mult_tag = M_CN0;
        mult_shift = 5'd16;
      end
      S_AID: begin
        mult_issue = 1'b1;
        mult_a = doppler;
        mult_b = OPERAND_W'(AID_MANT);
        mult_tag = M_AID;
        mult_shift = AID_SHIFT;
      end
      S_DLL: begin
        mult_issue = cordic_have[C_RATIO];
        mult_a = ratio_zero ? '0 : OPERAND_W'(ratio);
        mult_b = OPERAND_W'(dll_gain.mant);
        mult_tag = M_DLL;
        mult_shift = dll_gain.shift;
      end
      default: ;
    endcase
  end

  // multiplier tag pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_valid_pipe <= '0;
    end else begin
      mult_valid_pipe <= {mult_valid_pipe[0], mult_issue};
    end
  end

  always_ff @(posedge clk) begin
    mult_tag_pipe[0]   <= mult_tag;
    mult_tag_pipe[1]   <= mult_tag_pipe[0];
    mult_shift_pipe[0] <= mult_shift;
    mult_shift_pipe[1] <= mult_shift_pipe[0];
    if (mult_valid_pipe[1]) begin
      term[mult_tag_pipe[1]] <= round_shift(product, mult_shift_pipe[1]);
    end
  end

  // cordic results
  always_ff @(posedge clk) begin
    if (cordic_out_valid) begin
      case (cordic_out_tag)
        C_PROMPT: phi_atan <= cordic_z;
        C_NORM:   ratio_norm <= cordic_z;
        C_FIRST:  angle_first <= cordic_z;
        C_SECOND: angle_second <= cordic_z;
        C_EARLY:  mag_early <= cordic_mag;
        C_LATE:   mag_late <= cordic_mag;
        default:  ratio <= cordic_z;
      endcase
    end
  end

  // normalized costas error in phase lock, atan angle otherwise
  always_ff @(posedge clk) begin
    if (step == S_SUMS) begin
      if (!norm_use) begin
        phi <= phi_atan;
      end else if (term[M_NORM] > wide_t'(ANGLE_MAX)) begin
        phi <= ANGLE_MAX;
      end else if (term[M_NORM] < -wide_t'(ANGLE_MAX) - 1) begin
        phi <= -ANGLE_MAX - 1'b1;
      end else begin
        phi <= ANGLE_W'(term[M_NORM]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_have <= '0;
    end else if (update_start) begin
      cordic_have <= '0;
    end else if (cordic_out_valid) begin
      cordic_have[cordic_out_tag] <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_mult_unused_tag :
  assert property (@(posedge clk) disable iff (!rst_n) mult_issue |-> int'(mult_tag) < NUM_MULT_TAGS)
  else $error("drn_trk_ops: bad multiplier tag");
`endif

endmodule
