module drn_fe_blank
  import drn_pkg::*;
#(
    parameter  int unsigned Y_W     = 17,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned PRE_W   = $clog2(DEPTH),
    localparam int unsigned POST_W  = 8,
    localparam int unsigned LIMIT_W = 16,
    localparam int unsigned CLIP_W  = 8,
    localparam int unsigned RATE_W  = 24,
    localparam int unsigned MAG_W   = Y_W - 6,
    localparam int unsigned POW_W   = 2 * MAG_W,
    localparam int unsigned EST_W   = POW_W + 8,
    localparam int unsigned THR_W   = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      enable,
    input  logic                      out_enable,
    input  logic        [  THR_W-1:0] thresh,
    input  logic        [        4:0] est_shift,
    input  logic        [        4:0] slow_shift,
    input  logic        [  PRE_W-1:0] pre,
    input  logic        [ POST_W-1:0] post,
    input  logic        [LIMIT_W-1:0] cap,
    input  logic        [LIMIT_W-1:0] settle,
    input  logic        [LIMIT_W-1:0] resume,
    input  logic        [ CLIP_W-1:0] clip,
    input  logic                      x_valid,
    input  logic signed [    Y_W-1:0] x_i,
    input  logic signed [    Y_W-1:0] x_q,
    input  logic                      x_saturated,
    output logic                      out_valid,
    output logic signed [    Y_W-1:0] out_i,
    output logic signed [    Y_W-1:0] out_q,
    output logic                      out_blank,
    output logic        [  EST_W-1:0] estimate,
    output logic                      evt_cap
);

  typedef struct packed {
    logic signed [Y_W-1:0] i;
    logic signed [Y_W-1:0] q;
  } iq_t;

  // saturation rate time constant, and the rate below which a saturated sample is rare
  localparam int unsigned RATE_SHIFT = 14;
  localparam logic signed [RATE_W+1:0] RATE_ONE = (RATE_W + 2)'(1) <<< RATE_W;
  localparam logic [RATE_W-1:0] RATE_RARE = RATE_W'(1) << (RATE_W - 6);

  logic [4:0] stage;
  iq_t [DEPTH-1:0] line;
  logic [DEPTH-1:0] pulses;
  logic [DEPTH-1:0] pre_mask;
  logic [DEPTH-1:0] reach_back;
  logic [DEPTH-1:0] reach_mask;

  logic signed [MAG_W-1:0] mag_i;
  logic signed [MAG_W-1:0] mag_q;
  logic [2*MAG_W-1:0] square_i;
  logic [2*MAG_W-1:0] square_q;
  logic [EST_W+THR_W-1:0] limit_product;
  logic [POW_W-1:0] power;
  logic [EST_W+THR_W-1:0] limit;

  logic over;
  logic over_q;
  logic [CLIP_W-1:0] saturated_run;
  logic clipped;
  logic saturated;
  logic [RATE_W-1:0] rate;
  logic signed [RATE_W+1:0] rate_error;
  logic rare;
  logic raw;
  logic armed;
  logic suspended;
  logic [LIMIT_W-1:0] run;
  logic [LIMIT_W-1:0] gap;
  logic [LIMIT_W-1:0] settled;
  logic pulse;
  logic slow;
  logic signed [EST_W:0] est_error;
  logic [POST_W-1:0] post_left;
  logic blank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[3:0], x_valid};
    end
  end

  // instantaneous power on the top bits of the sample
  assign mag_i = MAG_W'(x_i >>> 6);
  assign mag_q = MAG_W'(x_q >>> 6);

  drn_mult #(
      .A_W   (MAG_W),
      .B_W   (MAG_W),
      .SIGNED(1'b1)
  ) u_square_i (
      .clk(clk),
      .a  (mag_i),
      .b  (mag_i),
      .p  (square_i)
  );

  drn_mult #(
      .A_W   (MAG_W),
      .B_W   (MAG_W),
      .SIGNED(1'b1)
  ) u_square_q (
      .clk(clk),
      .a  (mag_q),
      .b  (mag_q),
      .p  (square_q)
  );

  // threshold as a multiple of the estimate, 4 fraction bits
  drn_mult #(
      .A_W   (EST_W),
      .B_W   (THR_W),
      .SIGNED(1'b0)
  ) u_limit (
      .clk(clk),
      .a  (estimate),
      .b  (thresh),
      .p  (limit_product)
  );

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      power <= square_i + square_q;
      limit <= limit_product;
    end
    if (stage[2]) begin
      over_q <= over;
    end
  end

  // delay line, so a pulse can reach back over the samples before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line <= '0;
    end else if (x_valid) begin
      line <= {line[DEPTH-2:0], iq_t'{i: x_i, q: x_q}};
    end
  end

  // saturated samples in a row, including the newest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_run <= '0;
    end else if (!enable) begin
      saturated_run <= '0;
    end else if (x_valid) begin
      if (!x_saturated) begin
        saturated_run <= '0;
      end else if (saturated_run != '1) begin
        saturated_run <= saturated_run + 1'b1;
      end
    end
  end

  // saturation rate outside clipped rows, 24 fraction bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated <= 1'b0;
      rate <= '0;
      rate_error <= '0;
    end else if (!enable) begin
      saturated <= 1'b0;
      rate <= '0;
      rate_error <= '0;
    end else begin
      if (x_valid) begin
        saturated <= x_saturated;
      end
      if (stage[2]) begin
        rate_error <= (saturated ? RATE_ONE : '0) - $signed({2'b00, rate});
      end
      if (stage[3] && !clipped) begin
        rate <= RATE_W'($signed({2'b00, rate}) + (rate_error >>> RATE_SHIFT));
      end
    end
  end

  assign rare    = clip != '0 && rate < RATE_RARE;

  // pulse decision
  assign over    = (EST_W + THR_W)'({power, 12'd0}) > limit;
  assign clipped = clip != '0 && saturated_run >= clip;
  assign armed   = settled >= settle;
  assign raw     = enable && armed && (over_q || clipped || (saturated && rare));

  always_comb begin
    pulse = 1'b0;
    if (raw && !suspended && run != cap) begin
      pulse = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= '0;
      gap <= '0;
      suspended <= 1'b0;
      settled <= '0;
      evt_cap <= 1'b0;
      pulses <= '0;
      reach_back <= '0;
      slow <= 1'b0;
      est_error <= '0;
    end else begin
      evt_cap <= 1'b0;
      if (!enable) begin
        run <= '0;
        gap <= '0;
        suspended <= 1'b0;
        settled <= '0;
        pulses <= '0;
        reach_back <= '0;
        slow <= 1'b0;
        est_error <= '0;
      end else if (stage[3]) begin
        if (settled != '1) begin
          settled <= settled + 1'b1;
        end
        if (!raw) begin
          if (gap >= resume) begin
            run <= '0;
            gap <= '0;
            suspended <= 1'b0;
          end else begin
            gap <= gap + 1'b1;
          end
        end else begin
          gap <= '0;
          if (!suspended) begin
            if (run == cap) begin
              suspended <= 1'b1;
              evt_cap   <= 1'b1;
            end else begin
              run <= run + 1'b1;
            end
          end
        end
        pulses <= {pulses[DEPTH-2:0], pulse};
        reach_back <= {reach_back[DEPTH-2:0], 1'b0} | (pulse && clipped ? reach_mask : '0);
        slow <= pulse;
      end else if (stage[2]) begin
        est_error <= $signed({1'b0, power, 8'd0}) - $signed({1'b0, estimate});
      end
    end
  end

  // running power estimate, 8 fraction bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate <= '0;
    end else if (!enable) begin
      estimate <= '0;
    end else if (stage[4]) begin
      estimate <=
          EST_W'($signed({1'b0, estimate}) + (est_error >>> (slow ? slow_shift : est_shift)));
    end
  end

  // blank window around each pulse
  always_comb begin
    for (int unsigned k = 0; k < DEPTH; k++) begin
      pre_mask[k] = k >= DEPTH - 1 - int'(pre);
    end
  end

  // the output belongs to the next step, so it needs that step's enable as well as this
  // one's, whose clear of the pulse history is not visible until the next cycle, and
  // a clipped pulse also blanks the saturated samples before it that are still in the line
  always_comb begin
    for (int unsigned k = 0; k < DEPTH; k++) begin
      reach_mask[k] = k != 0 && k < int'(saturated_run);
    end
  end

  assign blank = out_enable && enable &&
      (|(pulses & pre_mask) || reach_back[DEPTH-1] || post_left != '0);

  // the output leaves as a new sample enters, so it only uses decisions of earlier
  // samples and is never waiting on the multiplier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_left <= '0;
      out_valid <= 1'b0;
      out_i <= '0;
      out_q <= '0;
      out_blank <= 1'b0;
    end else begin
      out_valid <= x_valid;
      if (x_valid) begin
        if (!out_enable || !enable) begin
          post_left <= '0;
        end else if (pulses[DEPTH-1]) begin
          post_left <= post;
        end else if (post_left != '0) begin
          post_left <= post_left - 1'b1;
        end
      end
      if (x_valid) begin
        out_i <= blank ? '0 : line[DEPTH-1].i;
        out_q <= blank ? '0 : line[DEPTH-1].q;
        out_blank <= blank;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_cap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) evt_cap |=> !evt_cap)
  else $error("drn_fe_blank: evt_cap held");
  a_blank_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_blank |-> out_i == '0 && out_q == '0)
  else $error("drn_fe_blank: blanked sample not zeroed");
  a_suspended_at_cap :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(suspended) |-> $past(run == cap))
  else $error("drn_fe_blank: suspended before the cap");
  a_saturation_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enable |=> saturated_run == '0 && rate == '0 && reach_back == '0)
  else $error("drn_fe_blank: saturation state kept while disabled");
  a_reach_clipped :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage[3] && enable && !(pulse && clipped) |=>
      reach_back == $past(
      {reach_back[DEPTH-2:0], 1'b0}
  ))
  else $error("drn_fe_blank: reach-back set without a clipped pulse");
  a_period :
  assert property (@(posedge clk) disable iff (!rst_n) x_valid |=> !x_valid [* 5])
  else $error("drn_fe_blank: samples closer than the pipeline");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
