module drn_fe_snap
  import drn_pkg::*;
#(
    parameter int unsigned Y_W = 17,
    localparam int unsigned MIX_W = Y_W - 8,
    localparam int unsigned TRIG_W = 8,
    localparam int unsigned PROD_W = MIX_W + TRIG_W,
    localparam int unsigned Z_W = PROD_W + 1,
    localparam int unsigned OUT_W = Z_W + 4,
    localparam int unsigned ABS_W = OUT_W,
    localparam int unsigned SUM_W = ABS_W + 1,
    localparam int unsigned MAG_FRAC = 8,
    localparam int unsigned MAG_SHIFT = 10,
    localparam int unsigned MAG_W = SUM_W + MAG_FRAC
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic             [     31:0] if_word,
    input  logic                         restart,
    input  logic             [     31:0] restart_offset,
    input  logic                         x_valid,
    input  logic signed      [  Y_W-1:0] y_i,
    input  logic signed      [  Y_W-1:0] y_q,
    output logic                         snap_valid,
    output drn_snap_sample_t             snap_sample,
    output logic             [     31:0] offset,
    output logic             [MAG_W-1:0] magnitude,
    output logic             [ABS_W-1:0] threshold
);

  localparam int unsigned TAPS = 5;

  // quarter wave of 127 cos(2 pi (j + 1/2) / 64)
  localparam logic [15:0][TRIG_W-1:0] QUARTER = {
    8'd6,
    8'd19,
    8'd31,
    8'd43,
    8'd54,
    8'd65,
    8'd76,
    8'd85,
    8'd94,
    8'd102,
    8'd109,
    8'd115,
    8'd120,
    8'd123,
    8'd126,
    8'd127
  };

  logic [31:0] phase;
  logic [31:0] phase_used;
  logic [31:0] word;
  logic restart_pending;
  logic era;

  logic [8:0] stage;
  logic [9:0] stage_era;
  logic [4:0] stage_restart;

  logic signed [MIX_W-1:0] mix_i;
  logic signed [MIX_W-1:0] mix_q;
  logic signed [TRIG_W-1:0] cos_now;
  logic signed [TRIG_W-1:0] sin_now;
  logic signed [TRIG_W-1:0] cos_q;
  logic signed [TRIG_W-1:0] sin_q;
  logic signed [MIX_W-1:0] op_a;
  logic signed [MIX_W-1:0] op_b;
  logic signed [TRIG_W-1:0] trig_a;
  logic signed [TRIG_W-1:0] trig_b;
  logic signed [PROD_W-1:0] prod_a;
  logic signed [PROD_W-1:0] prod_b;

  logic signed [Z_W-1:0] z_i;
  logic signed [Z_W-1:0] z_q;
  logic signed [TAPS-1:0][Z_W-1:0] hist_i;
  logic signed [TAPS-1:0][Z_W-1:0] hist_q;
  logic [1:0] decimation;
  logic [1:0] decimation_now;
  logic primed;
  logic fire;

  logic signed [Z_W:0] outer_i;
  logic signed [Z_W:0] outer_q;
  logic signed [Z_W:0] inner_i;
  logic signed [Z_W:0] inner_q;
  logic signed [Z_W-1:0] centre_i;
  logic signed [Z_W-1:0] centre_q;
  logic signed [OUT_W-1:0] wing_i;
  logic signed [OUT_W-1:0] wing_q;
  logic signed [OUT_W-1:0] mid_i;
  logic signed [OUT_W-1:0] mid_q;
  logic signed [OUT_W-1:0] filtered_i;
  logic signed [OUT_W-1:0] filtered_q;
  logic [ABS_W-1:0] abs_i;
  logic [ABS_W-1:0] abs_q;
  logic neg_i;
  logic neg_q;
  logic [SUM_W-1:0] abs_sum;
  logic signed [MAG_W:0] magnitude_error;
  logic [10:7] fired;
  logic [13:11] tracked;

  function automatic logic signed [TRIG_W-1:0] cosine(logic [5:0] index);
    logic [3:0] j;
    logic signed [TRIG_W-1:0] result;
    j = index[3:0];
    case (index[5:4])
      2'd0: result = QUARTER[j];
      2'd1: result = -QUARTER[4'd15-j];
      2'd2: result = -QUARTER[j];
      default: result = QUARTER[4'd15-j];
    endcase
    return result;
  endfunction

  function automatic logic signed [TRIG_W-1:0] sine(logic [5:0] index);
    logic [3:0] j;
    logic signed [TRIG_W-1:0] result;
    j = index[3:0];
    case (index[5:4])
      2'd0: result = QUARTER[4'd15-j];
      2'd1: result = QUARTER[j];
      2'd2: result = -QUARTER[4'd15-j];
      default: result = -QUARTER[j];
    endcase
    return result;
  endfunction

  function automatic logic [ABS_W-1:0] absolute(logic signed [OUT_W-1:0] value);
    return value < 0 ? ABS_W'(-value) : ABS_W'(value);
  endfunction

  // stage valids, whose era bit marks samples taken before the latest restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
      stage_era <= '0;
      stage_restart <= '0;
    end else begin
      stage <= {stage[7:0], x_valid};
      stage_era <= {stage_era[8:0], era};
      stage_restart <= {stage_restart[3:0], restart_pending};
    end
  end

  // nco
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset <= '0;
      word <= '0;
      restart_pending <= 1'b0;
      era <= 1'b0;
      phase <= '0;
      phase_used <= '0;
    end else begin
      word <= if_word + offset;
      if (restart) begin
        offset <= restart_offset;
        restart_pending <= 1'b1;
        era <= !era;
      end else if (x_valid) begin
        restart_pending <= 1'b0;
      end
      if (x_valid) begin
        phase_used <= restart_pending ? '0 : phase;
      end
      if (stage[1]) begin
        phase <= phase_used + word;
      end
    end
  end

  // mixer, two products per cycle over two cycles
  assign mix_i = MIX_W'(y_i >>> 8);
  assign mix_q = MIX_W'(y_q >>> 8);
  assign cos_now = cosine(phase_used[31:26]);
  assign sin_now = sine(phase_used[31:26]);
  assign op_a = stage[0] ? mix_i : mix_q;
  assign op_b = stage[0] ? mix_q : mix_i;
  assign trig_a = stage[0] ? cos_now : cos_q;
  assign trig_b = stage[0] ? sin_now : sin_q;

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      cos_q <= cos_now;
      sin_q <= sin_now;
    end
  end

  drn_mult #(
      .A_W   (MIX_W),
      .B_W   (TRIG_W),
      .SIGNED(1'b1)
  ) u_mult_a (
      .clk(clk),
      .a  (op_a),
      .b  (trig_a),
      .p  (prod_a)
  );

  drn_mult #(
      .A_W   (MIX_W),
      .B_W   (TRIG_W),
      .SIGNED(1'b1)
  ) u_mult_b (
      .clk(clk),
      .a  (op_b),
      .b  (trig_b),
      .p  (prod_b)
  );

  always_ff @(posedge clk) begin
    if (stage[2]) begin
      z_i <= Z_W'(prod_a) + Z_W'(prod_b);
    end
    if (stage[3]) begin
      z_q <= Z_W'(prod_a) - Z_W'(prod_b);
    end
  end

  // decimation phase, restarted with the nco
  assign decimation_now = stage_restart[4] ? 2'd0 : decimation;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decimation <= '0;
      primed <= 1'b0;
      fire <= 1'b0;
    end else begin
      fire <= 1'b0;
      if (stage[4]) begin
        decimation <= (decimation_now == 2'd2) ? 2'd0 : decimation_now + 1'b1;
        if (decimation_now == 2'd1) begin
          primed <= 1'b1;
          fire   <= primed && !stage_restart[4];
        end
        if (stage_restart[4]) begin
          primed <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[4]) begin
      hist_i <= {hist_i[TAPS-2:0], z_i};
      hist_q <= {hist_q[TAPS-2:0], z_q};
    end
  end

  // 1 2 3 2 1 filter over the five latest mixed samples
  always_ff @(posedge clk) begin
    outer_i <= (Z_W + 1)'($signed(hist_i[0])) + (Z_W + 1)'($signed(hist_i[4]));
    outer_q <= (Z_W + 1)'($signed(hist_q[0])) + (Z_W + 1)'($signed(hist_q[4]));
    inner_i <= (Z_W + 1)'($signed(hist_i[1])) + (Z_W + 1)'($signed(hist_i[3]));
    inner_q <= (Z_W + 1)'($signed(hist_q[1])) + (Z_W + 1)'($signed(hist_q[3]));
    centre_i <= $signed(hist_i[2]);
    centre_q <= $signed(hist_q[2]);

    wing_i <= OUT_W'(outer_i) + (OUT_W'(inner_i) <<< 1);
    wing_q <= OUT_W'(outer_q) + (OUT_W'(inner_q) <<< 1);
    mid_i <= OUT_W'(centre_i) + (OUT_W'(centre_i) <<< 1);
    mid_q <= OUT_W'(centre_q) + (OUT_W'(centre_q) <<< 1);

    filtered_i <= wing_i + mid_i;
    filtered_q <= wing_q + mid_q;

    abs_i <= absolute(filtered_i);
    abs_q <= absolute(filtered_q);
    neg_i <= filtered_i < 0;
    neg_q <= filtered_q < 0;
  end

  // each two-bit code v stands for the level 2v + 1, so a magnitude at or above the
  // threshold gives 01 (+3) or 10 (-3) and a smaller one 00 (+1) or 11 (-1)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired <= '0;
    end else begin
      fired <= {fired[9:7], fire};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid  <= 1'b0;
      snap_sample <= '0;
    end else begin
      snap_valid <= fired[10] && stage_era[9] == era;
      if (fired[10] && stage_era[9] == era) begin
        snap_sample <= '{
            i: {neg_i, neg_i ^ (abs_i >= threshold)},
            q: {neg_q, neg_q ^ (abs_q >= threshold)}
        };
      end
    end
  end

  // threshold tracks the mean of |I| + |Q|
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked <= '0;
      abs_sum <= '0;
      magnitude_error <= '0;
      magnitude <= '0;
      threshold <= '0;
    end else begin
      tracked <= {tracked[12:11], fired[10]};
      if (fired[10]) begin
        abs_sum <= SUM_W'(abs_i) + SUM_W'(abs_q);
      end
      if (tracked[11]) begin
        magnitude_error <= $signed({1'b0, abs_sum, MAG_FRAC'(0)}) - $signed({1'b0, magnitude});
      end
      if (tracked[12]) begin
        magnitude <= MAG_W'($signed({1'b0, magnitude}) + (magnitude_error >>> MAG_SHIFT));
      end
      if (tracked[13]) begin
        threshold <= ABS_W'(magnitude >> (MAG_FRAC + 1)) + ABS_W'(magnitude >> (MAG_FRAC + 3));
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_restart_on_tick_gap :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> !x_valid)
  else $error("drn_fe_snap: restart in the cycle of a new sample");
  a_one_sample_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) x_valid |-> !(|stage[8:0]))
  else $error("drn_fe_snap: samples closer than the pipeline allows");
  a_output_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_valid |=> !snap_valid [* 3 * SAMPLE_PERIOD - 1])
  else $error("drn_fe_snap: outputs faster than 20.46 MS/s");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
