module drn_fe_dc
  import drn_pkg::*;
#(
    parameter  int unsigned FRAC = 12,
    localparam int unsigned DC_W = 4 + FRAC,
    localparam int unsigned Y_W  = DC_W + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   enable,
    input  logic        [     3:0] shift,
    input  logic                   x_valid,
    input  logic        [     3:0] x_i,
    input  logic        [     3:0] x_q,
    output logic                   y_valid,
    output logic signed [ Y_W-1:0] y_i,
    output logic signed [ Y_W-1:0] y_q,
    output logic signed [DC_W-1:0] dc_i,
    output logic signed [DC_W-1:0] dc_q
);

  logic signed [Y_W-1:0] diff_i;
  logic signed [Y_W-1:0] diff_q;
  logic signed [Y_W-1:0] step_i;
  logic signed [Y_W-1:0] step_q;

  // input scaled to the estimate's fixed point, less the estimate
  assign diff_i = (Y_W'($signed(x_i)) <<< FRAC) - Y_W'(dc_i);
  assign diff_q = (Y_W'($signed(x_q)) <<< FRAC) - Y_W'(dc_q);
  assign step_i = y_i >>> shift;
  assign step_q = y_q >>> shift;

  // first-order estimate, held at zero while disabled and updated in the cycle after
  // the difference is registered, which splits the loop over two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_i <= '0;
      dc_q <= '0;
    end else if (!enable) begin
      dc_i <= '0;
      dc_q <= '0;
    end else if (y_valid) begin
      dc_i <= DC_W'(dc_i + step_i);
      dc_q <= DC_W'(dc_q + step_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_valid <= 1'b0;
      y_i <= '0;
      y_q <= '0;
    end else begin
      y_valid <= x_valid;
      if (x_valid) begin
        y_i <= diff_i;
        y_q <= diff_q;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_dc_held :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> dc_i == '0 && dc_q == '0)
  else $error("drn_fe_dc: estimate not cleared while disabled");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
