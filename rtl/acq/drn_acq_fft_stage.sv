module drn_acq_fft_stage
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter int unsigned SPAN = 16,
    parameter int unsigned TWIDDLE = 2
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic        [BIN_W-1:0]            in_pos,
    input  logic signed [      1:0][FFT_W-1:0] in_data,
    output logic                               out_valid,
    output logic        [BIN_W-1:0]            out_pos,
    output logic signed [      1:0][FFT_W-1:0] out_data
);

  localparam int unsigned STEP = 16 / SPAN;
  localparam logic [BIN_W-1:0] SPAN_BIT = BIN_W'(SPAN);
  localparam logic [BIN_W-1:0] SPAN_MASK = BIN_W'(SPAN - 1);
  localparam int unsigned PROD_W = FFT_W + TWIDDLE_W;

  typedef logic signed [1:0][FFT_W-1:0] cplx_t;

  cplx_t delay_line[SPAN];
  logic [SPAN-1:0] valid_line;
  cplx_t delay_out;
  cplx_t delay_in;
  cplx_t butterfly;
  logic first_half;

  cplx_t y_q;
  logic [BIN_W-1:0] y_pos_q;
  logic y_valid_q;

  assign first_half = (in_pos & SPAN_BIT) == '0;
  assign delay_out  = delay_line[SPAN-1];

  // sums leave in the second half, differences wait in the delay line
  always_comb begin
    if (first_half) begin
      delay_in  = in_data;
      butterfly = delay_out;
    end else begin
      delay_in[0]  = delay_out[0] - in_data[0];
      delay_in[1]  = delay_out[1] - in_data[1];
      butterfly[0] = delay_out[0] + in_data[0];
      butterfly[1] = delay_out[1] + in_data[1];
    end
  end

  always_ff @(posedge clk) begin
    delay_line[0] <= delay_in;
    for (int unsigned i = 1; i < SPAN; i++) begin
      delay_line[i] <= delay_line[i-1];
    end
    y_q <= butterfly;
    y_pos_q <= in_pos - SPAN_BIT;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
      y_valid_q  <= 1'b0;
    end else begin
      valid_line <= SPAN'({valid_line, in_valid});
      y_valid_q  <= valid_line[SPAN-1];
    end
  end

  if (TWIDDLE == 2) begin : g_full
    logic [3:0] k;
    logic signed [TWIDDLE_W-1:0] w_cos;
    logic signed [TWIDDLE_W-1:0] w_sin;
    logic [PROD_W-1:0] prod_rc;
    logic [PROD_W-1:0] prod_is;
    logic [PROD_W-1:0] prod_rs;
    logic [PROD_W-1:0] prod_ic;
    logic signed [PROD_W:0] sum_re;
    logic signed [PROD_W:0] sum_im;
    logic [2:0][BIN_W-1:0] pos_pipe;
    logic [2:0] valid_pipe;

    // index n of a difference output selects w^(n x 32 / 2h)
    assign k = ((y_pos_q & SPAN_BIT) != '0) ? 4'(32'(y_pos_q & SPAN_MASK) * STEP) : 4'd0;
    assign w_cos = $signed(TWIDDLE_COS[k]);
    assign w_sin = $signed(TWIDDLE_SIN[k]);

    drn_mult #(
        .A_W(FFT_W),
        .B_W(TWIDDLE_W)
    ) u_mult_rc (
        .clk(clk),
        .a  (y_q[0]),
        .b  (w_cos),
        .p  (prod_rc)
    );
    drn_mult #(
        .A_W(FFT_W),
        .B_W(TWIDDLE_W)
    ) u_mult_is (
        .clk(clk),
        .a  (y_q[1]),
        .b  (w_sin),
        .p  (prod_is)
    );
    drn_mult #(
        .A_W(FFT_W),
        .B_W(TWIDDLE_W)
    ) u_mult_rs (
        .clk(clk),
        .a  (y_q[0]),
        .b  (w_sin),
        .p  (prod_rs)
    );
    drn_mult #(
        .A_W(FFT_W),
        .B_W(TWIDDLE_W)
    ) u_mult_ic (
        .clk(clk),
        .a  (y_q[1]),
        .b  (w_cos),
        .p  (prod_ic)
    );

    always_ff @(posedge clk) begin
      sum_re <= (PROD_W + 1)'($signed(prod_rc)) - (PROD_W + 1)'($signed(prod_is));
      sum_im <= (PROD_W + 1)'($signed(prod_rs)) + (PROD_W + 1)'($signed(prod_ic));
      out_data[0] <= FFT_W'((sum_re + (PROD_W + 1)'(8192)) >>> 14);
      out_data[1] <= FFT_W'((sum_im + (PROD_W + 1)'(8192)) >>> 14);
      pos_pipe <= {pos_pipe[1:0], y_pos_q};
      out_pos <= pos_pipe[2];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_pipe <= '0;
        out_valid  <= 1'b0;
      end else begin
        valid_pipe <= {valid_pipe[1:0], y_valid_q};
        out_valid  <= valid_pipe[2];
      end
    end

  end else if (TWIDDLE == 1) begin : g_minus_j
    // w^8 = -j is a swap and a negation
    logic rotate;
    assign rotate = (y_pos_q & SPAN_BIT) != '0 && (y_pos_q & SPAN_MASK) != '0;

    always_ff @(posedge clk) begin
      if (rotate) begin
        out_data[0] <= y_q[1];
        out_data[1] <= -y_q[0];
      end else begin
        out_data <= y_q;
      end
      out_pos <= y_pos_q;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid <= 1'b0;
      end else begin
        out_valid <= y_valid_q;
      end
    end

  end else begin : g_plain
    assign out_data  = y_q;
    assign out_pos   = y_pos_q;
    assign out_valid = y_valid_q;
  end

  if (!((TWIDDLE == 2 && SPAN inside {4, 8, 16}) || (TWIDDLE == 1 && SPAN == 2) ||
        (TWIDDLE == 0 && SPAN == 1))) begin : g_bad_stage
    $error("drn_acq_fft_stage: twiddle kind %0d does not fit span %0d", TWIDDLE, SPAN);
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_valid_block :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_pos != '0 |-> $past(
      out_valid
  ))
  else $error("drn_acq_fft_stage: block started away from position 0");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
