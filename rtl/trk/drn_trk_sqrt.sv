module drn_trk_sqrt
  import drn_trk_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic [POWER_W-1:0] radicand,
    output logic [ ROOT_W-1:0] root,
    output logic               done
);

  localparam int unsigned REM_W = ROOT_W + 2;
  localparam int unsigned COUNT_W = $clog2(ROOT_W + 1);

  logic busy;
  logic [COUNT_W-1:0] left;
  logic [POWER_W-1:0] bits;
  // the remainder stays at most twice the root, so the top bits are zero where they are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REM_W-1:0] remainder;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REM_W-1:0] shifted;
  logic [REM_W-1:0] trial;
  logic [REM_W:0] difference;

  // one root bit per cycle, two radicand bits brought down each time
  assign shifted = {remainder[REM_W-3:0], bits[POWER_W-1-:2]};
  assign trial = {root, 2'b01};
  assign difference = {1'b0, shifted} - {1'b0, trial};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      left <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy <= 1'b1;
        left <= COUNT_W'(ROOT_W);
      end else if (busy) begin
        left <= left - 1'b1;
        if (left == COUNT_W'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      bits <= radicand;
      remainder <= '0;
      root <= '0;
    end else if (busy) begin
      bits <= bits << 2;
      if (!difference[REM_W]) begin
        remainder <= difference[REM_W-1:0];
        root <= {root[ROOT_W-2:0], 1'b1};
      end else begin
        remainder <= shifted;
        root <= {root[ROOT_W-2:0], 1'b0};
      end
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("drn_trk_sqrt: started while busy");
`endif

endmodule
