module drn_fe_notch
  import drn_pkg::*;
#(
    parameter  int unsigned Y_W     = 17,
    localparam int unsigned F_W     = Y_W + 7,
    localparam int unsigned Z_W     = 18,
    localparam int unsigned Z_FRAC  = 16,
    localparam int unsigned PROD_W  = F_W + Z_W,
    localparam int unsigned SUM_W   = PROD_W + 1,
    localparam int unsigned P_W     = SUM_W - Z_FRAC,
    localparam int unsigned G_SHIFT = 8,
    localparam int unsigned D_W     = Z_W + 2,
    localparam int unsigned NOTCHES = 2
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic        [NOTCHES-1:0]            enable,
    input  logic        [        3:0]            pole_shift,
    input  logic        [        4:0]            step_shift,
    input  logic                                 x_valid,
    input  logic signed [    Y_W-1:0]            x_i,
    input  logic signed [    Y_W-1:0]            x_q,
    input  logic                                 x_blank,
    output logic                                 y_valid,
    output logic signed [    Y_W-1:0]            y_i,
    output logic signed [    Y_W-1:0]            y_q,
    output logic                                 y_blank,
    output logic        [NOTCHES-1:0][2*Z_W-1:0] zero
);

  typedef struct packed {
    logic signed [F_W-1:0] i;
    logic signed [F_W-1:0] q;
  } f_t;

  typedef struct packed {
    logic signed [Z_W-1:0] i;
    logic signed [Z_W-1:0] q;
  } z_t;

  typedef struct packed {
    logic signed [Y_W-1:0] i;
    logic signed [Y_W-1:0] q;
  } y_t;

  typedef struct packed {
    logic signed [D_W-1:0] i;
    logic signed [D_W-1:0] q;
  } d_t;

  localparam logic signed [SUM_W-1:0] UNIT_NORM = SUM_W'(64'd1 << (2 * Z_FRAC));

  logic [8:0] stage;
  logic [3:0] pole_shift_q;
  logic [4:0] step_shift_q;
  y_t x_hold;
  logic blank_hold;
  f_t [NOTCHES-1:0] state;
  z_t [NOTCHES-1:0] coef;
  z_t [NOTCHES-1:0] trial;
  d_t [NOTCHES-1:0] pending;
  logic in_circle;

  f_t op_f;
  z_t op_b;
  logic signed [PROD_W-1:0] prod_rr;
  logic signed [PROD_W-1:0] prod_ii;
  logic signed [PROD_W-1:0] prod_ri;
  logic signed [PROD_W-1:0] prod_ir;
  logic correlate;
  logic correlate_d1;
  logic correlate_d2;
  logic signed [SUM_W-1:0] sum_i;
  logic signed [SUM_W-1:0] sum_q;
  logic signed [SUM_W-1:0] delta_i;
  logic signed [SUM_W-1:0] delta_q;

  logic signed [P_W-1:0] pole_i;
  logic signed [P_W-1:0] pole_q;
  logic signed [P_W-1:0] leak_i;
  logic signed [P_W-1:0] leak_q;
  logic signed [P_W-1:0] step_i;
  logic signed [P_W-1:0] step_q;
  y_t first;
  y_t first_in;
  y_t second_in;
  y_t second;
  y_t second_out;
  logic signed [P_W:0] sum_f_i;
  logic signed [P_W:0] sum_f_q;

  function automatic logic signed [Y_W-1:0] clamp_y(logic signed [P_W:0] value);
    logic signed [Y_W-1:0] result;
    if (value > (P_W + 1)'(2 ** (Y_W - 1) - 1)) begin
      result = Y_W'(2 ** (Y_W - 1) - 1);
    end else if (value < -(P_W + 1)'(2 ** (Y_W - 1))) begin
      result = Y_W'(-(2 ** (Y_W - 1)));
    end else begin
      result = Y_W'(value);
    end
    return result;
  endfunction

  function automatic logic signed [F_W-1:0] clamp_f(logic signed [P_W:0] value);
    logic signed [F_W-1:0] result;
    if (value > (P_W + 1)'(2 ** (F_W - 1) - 1)) begin
      result = F_W'(2 ** (F_W - 1) - 1);
    end else if (value < -(P_W + 1)'(2 ** (F_W - 1))) begin
      result = F_W'(-(2 ** (F_W - 1)));
    end else begin
      result = F_W'(value);
    end
    return result;
  endfunction

  function automatic logic signed [Z_W-1:0] clamp_z(logic signed [D_W:0] value);
    logic signed [Z_W-1:0] result;
    if (value > (D_W + 1)'(2 ** (Z_W - 1) - 1)) begin
      result = Z_W'(2 ** (Z_W - 1) - 1);
    end else if (value < -(D_W + 1)'(2 ** (Z_W - 1))) begin
      result = Z_W'(-(2 ** (Z_W - 1)));
    end else begin
      result = Z_W'(value);
    end
    return result;
  endfunction

  // a step wider than the zero's range saturates the trial alike, so D_W bits suffice
  function automatic logic signed [D_W-1:0] clamp_d(logic signed [SUM_W-1:0] value);
    logic signed [D_W-1:0] result;
    if (value > SUM_W'(2 ** (D_W - 1) - 1)) begin
      result = D_W'(2 ** (D_W - 1) - 1);
    end else if (value < -SUM_W'(2 ** (D_W - 1))) begin
      result = D_W'(-(2 ** (D_W - 1)));
    end else begin
      result = D_W'(value);
    end
    return result;
  endfunction

  function automatic logic signed [Z_W-1:0] add_step(logic signed [Z_W-1:0] value,
                                                     logic signed [D_W-1:0] step);
    return clamp_z((D_W + 1)'(value) + (D_W + 1)'(step));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[7:0], x_valid};
    end
  end

  // shift settings registered at the port, because each heads a shifter and an adder that
  // fill most of the cycle, so a new setting applies one cycle after it arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pole_shift_q <= '0;
      step_shift_q <= '0;
    end else begin
      pole_shift_q <= pole_shift;
      step_shift_q <= step_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (x_valid) begin
      x_hold <= '{i: x_i, q: x_q};
      blank_hold <= x_blank;
    end
  end

  // shared complex multiplier, whose cycles 0 and 1 form the pole terms of notch 0 and 1
  // (w times f), cycles 2 and 3 the squared magnitudes of their trial zeros, cycles 4
  // and 5 their gradients (conj(f) times v)
  always_comb begin
    op_f = state[0];
    op_b = coef[0];
    correlate = 1'b0;
    if (stage[0]) begin
      op_f = state[1];
      op_b = coef[1];
    end else if (stage[1]) begin
      op_f = '{i: F_W'($signed(trial[0].i)), q: F_W'($signed(trial[0].q))};
      op_b = trial[0];
      correlate = 1'b1;
    end else if (stage[2]) begin
      op_f = '{i: F_W'($signed(trial[1].i)), q: F_W'($signed(trial[1].q))};
      op_b = trial[1];
      correlate = 1'b1;
    end else if (stage[3]) begin
      op_b = '{i: Z_W'(first.i), q: Z_W'(first.q)};
      correlate = 1'b1;
    end else if (stage[4]) begin
      op_f = state[1];
      op_b = '{i: Z_W'(second.i), q: Z_W'(second.q)};
      correlate = 1'b1;
    end
  end

  drn_mult #(
      .A_W   (F_W),
      .B_W   (Z_W),
      .SIGNED(1'b1)
  ) u_mult_rr (
      .clk(clk),
      .a  (op_f.i),
      .b  (op_b.i),
      .p  (prod_rr)
  );

  drn_mult #(
      .A_W   (F_W),
      .B_W   (Z_W),
      .SIGNED(1'b1)
  ) u_mult_ii (
      .clk(clk),
      .a  (op_f.q),
      .b  (op_b.q),
      .p  (prod_ii)
  );

  drn_mult #(
      .A_W   (F_W),
      .B_W   (Z_W),
      .SIGNED(1'b1)
  ) u_mult_ri (
      .clk(clk),
      .a  (op_f.i),
      .b  (op_b.q),
      .p  (prod_ri)
  );

  drn_mult #(
      .A_W   (F_W),
      .B_W   (Z_W),
      .SIGNED(1'b1)
  ) u_mult_ir (
      .clk(clk),
      .a  (op_f.q),
      .b  (op_b.i),
      .p  (prod_ir)
  );

  always_ff @(posedge clk) begin
    correlate_d1 <= correlate;
    correlate_d2 <= correlate_d1;
    if (correlate_d2) begin
      sum_i <= SUM_W'(prod_rr) + SUM_W'(prod_ii);
      sum_q <= SUM_W'(prod_ri) - SUM_W'(prod_ir);
    end else begin
      sum_i <= SUM_W'(prod_rr) - SUM_W'(prod_ii);
      sum_q <= SUM_W'(prod_ri) + SUM_W'(prod_ir);
    end
  end

  // pole term scaled to sample units, and its leak through the pole radius
  assign pole_i = P_W'(sum_i >>> Z_FRAC);
  assign pole_q = P_W'(sum_q >>> Z_FRAC);
  assign leak_i = pole_i >>> pole_shift_q;
  assign leak_q = pole_q >>> pole_shift_q;

  // notch outputs, y = x - leak, and the leak's complement for the next f
  assign first_in = x_hold;
  assign second_in = enable[0] ? first : x_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first  <= '0;
      second <= '0;
      step_i <= '0;
      step_q <= '0;
    end else begin
      if (stage[2]) begin
        first.i <= clamp_y((P_W + 1)'(first_in.i) - (P_W + 1)'(leak_i));
        first.q <= clamp_y((P_W + 1)'(first_in.q) - (P_W + 1)'(leak_q));
        step_i  <= pole_i - leak_i;
        step_q  <= pole_q - leak_q;
      end else if (stage[3]) begin
        second.i <= clamp_y((P_W + 1)'(second_in.i) - (P_W + 1)'(leak_i));
        second.q <= clamp_y((P_W + 1)'(second_in.q) - (P_W + 1)'(leak_q));
        step_i   <= pole_i - leak_i;
        step_q   <= pole_q - leak_q;
      end
    end
  end

  // the new state is clamped a cycle after its add, which is safe because each gradient reads its
  // notch's state from before this update
  always_ff @(posedge clk) begin
    if (stage[3] || stage[4]) begin
      sum_f_i <= (P_W + 1)'(stage[3] ? first_in.i : second_in.i) + (P_W + 1)'(step_i);
      sum_f_q <= (P_W + 1)'(stage[3] ? first_in.q : second_in.q) + (P_W + 1)'(step_q);
    end
  end

  // the step of one sample is applied after the next sample has been filtered, and the
  // trial zero is squared on the shared multiplier and kept only inside the unit
  // circle, which bounds the pole radius by rho
  assign in_circle = sum_i <= UNIT_NORM;

  // filter state, zero and pending step, cleared while bypassed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= '0;
      coef    <= '0;
      trial   <= '0;
      pending <= '0;
    end else begin
      for (int unsigned n = 0; n < NOTCHES; n++) begin
        if (!enable[n]) begin
          state[n]   <= '0;
          coef[n]    <= '0;
          trial[n]   <= '0;
          pending[n] <= '0;
        end
      end
      if (stage[4] && enable[0]) begin
        state[0] <= '{i: clamp_f(sum_f_i), q: clamp_f(sum_f_q)};
      end
      if (stage[5] && enable[1]) begin
        state[1] <= '{i: clamp_f(sum_f_i), q: clamp_f(sum_f_q)};
      end

      // trial zeros
      if (stage[0] && enable[0]) begin
        trial[0] <= '{i: add_step(coef[0].i, pending[0].i), q: add_step(coef[0].q, pending[0].q)};
      end
      if (stage[1] && enable[1]) begin
        trial[1] <= '{i: add_step(coef[1].i, pending[1].i), q: add_step(coef[1].q, pending[1].q)};
      end

      // bound test
      if (stage[4] && enable[0] && in_circle) begin
        coef[0] <= trial[0];
      end
      if (stage[5] && enable[1] && in_circle) begin
        coef[1] <= trial[1];
      end

      // next step, none for a blanked sample
      if (stage[7] && enable[0]) begin
        pending[0] <= blank_hold ? '0 : d_t'{i: clamp_d(delta_i), q: clamp_d(delta_q)};
      end
      if (stage[8] && enable[1]) begin
        pending[1] <= blank_hold ? '0 : d_t'{i: clamp_d(delta_i), q: clamp_d(delta_q)};
      end
    end
  end

  // gradient scaled by the step size in a stage of its own, ahead of the add
  always_ff @(posedge clk) begin
    delta_i <= sum_i >>> (6'(G_SHIFT) + 6'(step_shift_q));
    delta_q <= sum_q >>> (6'(G_SHIFT) + 6'(step_shift_q));
  end

  assign second_out = enable[1] ? second : second_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_valid <= 1'b0;
      y_i <= '0;
      y_q <= '0;
      y_blank <= 1'b0;
    end else begin
      y_valid <= stage[4];
      if (stage[4]) begin
        y_i <= second_out.i;
        y_q <= second_out.q;
        y_blank <= blank_hold;
      end
    end
  end

  always_comb begin
    for (int unsigned n = 0; n < NOTCHES; n++) begin
      zero[n] = coef[n];
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_period :
  assert property (@(posedge clk) disable iff (!rst_n) x_valid |=> !x_valid [* 8])
  else $error("drn_fe_notch: samples closer than the shared datapath allows");
  a_bypass_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !enable[0] |=> coef[0] == '0)
  else $error("drn_fe_notch: bypassed zero not cleared");
  for (genvar n = 0; n < NOTCHES; n++) begin : g_bound
    logic signed [Z_W-1:0] zero_i;
    logic signed [Z_W-1:0] zero_q;
    logic [2*Z_W:0] norm;
    assign zero_i = coef[n].i;
    assign zero_q = coef[n].q;
    assign norm   = (2 * Z_W + 1)'(zero_i * zero_i) + (2 * Z_W + 1)'(zero_q * zero_q);
    a_zero_inside :
    assert property (@(posedge clk) disable iff (!rst_n) norm <= (2 * Z_W + 1)'(UNIT_NORM))
    else $error("drn_fe_notch: zero outside the unit circle");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
