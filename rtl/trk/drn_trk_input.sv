module drn_trk_input
  import drn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input drn_tick_t tick,
    input logic cmd_valid,
    output logic cmd_ready,
    input drn_chan_cmd_t cmd,
    input logic handover_valid,
    output logic handover_ready,
    input drn_handover_t handover,
    input logic take_cmd,
    input logic take_handover,
    input logic host_done,
    output logic awake,
    output logic [COUNT_W-1:0] now,
    output logic cmd_q_valid,
    output drn_chan_cmd_t cmd_q,
    output logic ho_q_valid,
    output drn_handover_t ho_q
);

  logic host_busy;
  logic ticked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      ticked <= 1'b0;
    end else if (tick.valid) begin
      now <= tick.count;
      ticked <= 1'b1;
    end
  end

  // no input is taken before the first cycle after reset has passed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake <= 1'b0;
    end else begin
      awake <= 1'b1;
    end
  end

  assign cmd_ready = awake && !host_busy;
  // a handover waits for the first tick, because its age is taken against the latched count
  assign handover_ready = awake && ticked && !ho_q_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q_valid <= 1'b0;
      host_busy   <= 1'b0;
      ho_q_valid  <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        cmd_q_valid <= 1'b1;
        host_busy   <= 1'b1;
      end else if (take_cmd) begin
        cmd_q_valid <= 1'b0;
      end
      if (host_done) begin
        host_busy <= 1'b0;
      end
      if (handover_valid && handover_ready) begin
        ho_q_valid <= 1'b1;
      end else if (take_handover) begin
        ho_q_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      cmd_q <= cmd;
    end
    if (handover_valid && handover_ready) begin
      ho_q <= handover;
    end
  end

`ifndef SYNTHESIS
  // disable iff samples the reset at the clock edge, which is intended here
  // verilator lint_off SYNCASYNCNET
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ))
  else $error("drn_trk: command changed while waiting");
  a_handover_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      handover_valid && !handover_ready |=> handover_valid && $stable(
      handover
  ))
  else $error("drn_trk: handover changed while waiting");
  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) host_done |-> host_busy)
  else $error("drn_trk: host completion without a command in flight");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
