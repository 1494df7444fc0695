module drn_acq_eval
  import drn_pkg::*;
  import drn_acq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      go,
    input  det_result_t               det,
    input  logic        [       15:0] search_alpha,
    input  logic        [       15:0] search_beta,
    input  logic        [       15:0] dwell_alpha,
    output logic                      busy,
    output logic                      done,
    output logic                      pass,
    output pass_kind_e                kind,
    output logic                      has_peak,
    output logic        [ CELL_W-1:0] peak,
    output logic        [   PAIR_W:0] addr,
    output logic        [  BIN_W-1:0] bin,
    output logic        [PHASE_W-1:0] phase,
    output logic        [ CELL_W-1:0] second,
    output logic        [ CELL_W-1:0] floor
);

  localparam int unsigned PRODUCT_W = 16 + CELL_W;

  logic [15:0] alpha;
  logic [15:0] beta;
  logic [PRODUCT_W-1:0] alpha_floor;
  logic [PRODUCT_W-1:0] beta_second;
  logic [2:0] valid;
  det_result_t det_q[3];
  logic [2:0][CELL_W-1:0] peak_q;
  logic [2:0] has_peak_q;
  logic pass_q;
  // verilator lint_off UNUSEDSIGNAL
  // the cell value is taken from peak_q
  cell_t winner;
  // verilator lint_on UNUSEDSIGNAL
  logic [PHASE_W:0] phase_sum;

  // a dwell is judged on its box peak and has no beta test
  assign alpha = (det.kind == PASS_VERIFY) ? dwell_alpha : search_alpha;
  assign beta  = (det.kind == PASS_VERIFY) ? 16'd0 : search_beta;

  drn_mult #(
      .A_W   (16),
      .B_W   (CELL_W),
      .SIGNED(1'b0)
  ) u_mult_alpha (
      .clk(clk),
      .a  (alpha),
      .b  (det.floor),
      .p  (alpha_floor)
  );

  drn_mult #(
      .A_W   (16),
      .B_W   (CELL_W),
      .SIGNED(1'b0)
  ) u_mult_beta (
      .clk(clk),
      .a  (beta),
      .b  (det.second),
      .p  (beta_second)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[1:0], go};
    end
  end

  // the 40-bit comparisons get a stage of their own
  always_ff @(posedge clk) begin
    det_q[0] <= det;
    det_q[1] <= det_q[0];
    det_q[2] <= det_q[1];
    peak_q[0] <= (det.kind == PASS_VERIFY) ? det.box.value : det.peak.value;
    peak_q[1] <= peak_q[0];
    peak_q[2] <= peak_q[1];
    has_peak_q[0] <= (det.kind == PASS_VERIFY) ? det.box.valid : det.peak.valid;
    has_peak_q[1] <= has_peak_q[0];
    has_peak_q[2] <= has_peak_q[1];
    pass_q <= has_peak_q[1] && PRODUCT_W'({peak_q[1], 8'd0}) > alpha_floor &&
        PRODUCT_W'({peak_q[1], 8'd0}) > beta_second;
  end

  assign winner = (det_q[2].kind == PASS_VERIFY) ? det_q[2].box : det_q[2].peak;
  assign phase_sum = (PHASE_W + 1)'(det_q[2].tau0) + (PHASE_W + 1)'(winner.addr);

  assign busy = valid != '0;
  assign done = valid[2];
  assign pass = pass_q;
  assign kind = det_q[2].kind;
  assign has_peak = has_peak_q[2];
  assign peak = peak_q[2];
  assign addr = winner.addr;
  assign bin = winner.bin;
  assign phase = (phase_sum >= (PHASE_W + 1)'(HALF_CHIP_PHASES)) ?
      PHASE_W'(phase_sum - (PHASE_W + 1)'(HALF_CHIP_PHASES)) : PHASE_W'(phase_sum);
  assign second = det_q[2].second;
  assign floor = det_q[2].floor;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> valid == '0)
  else $error("drn_acq_eval: pass results closer than four cycles");
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> phase < PHASE_W'(HALF_CHIP_PHASES))
  else $error("drn_acq_eval: phase out of range");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
