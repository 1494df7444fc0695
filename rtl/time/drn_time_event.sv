module drn_time_event
  import drn_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    event_in,
    input  drn_tick_t               tick,
    input  logic                    pop,
    output logic                    head_valid,
    output logic      [COUNT_W-1:0] head_count,
    output logic      [        3:0] head_phase,
    output logic      [LEVEL_W-1:0] level,
    output logic                    overflow,
    output logic                    evt_event
);

  localparam logic [3:0] PHASE_MAX = 4'hF;

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [3:0] phase;
  } stamp_t;

  logic synced;
  logic synced_q;
  logic rise;
  logic [3:0] phase_run;
  stamp_t now;
  stamp_t [1:0] past;
  stamp_t head;
  logic push_ready;

  drn_sync2 #(
      .WIDTH(1)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (event_in),
      .q    (synced)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced_q <= 1'b0;
    end else begin
      synced_q <= synced;
    end
  end

  assign rise = synced && !synced_q;

  // cycle within the sample period, zero in the tick cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_run <= PHASE_MAX;
    end else if (tick.valid) begin
      phase_run <= 4'd1;
    end else if (phase_run != PHASE_MAX) begin
      phase_run <= phase_run + 1'b1;
    end
  end

  assign now = '{count: tick.count, phase: tick.valid ? 4'd0 : phase_run};

  // an edge is seen two cycles after the cycle in which the pin was sampled high,
  // so the stamp is taken from two cycles back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past <= '0;
    end else begin
      past <= {past[0], now};
    end
  end

  drn_fifo #(
      .T    (stamp_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(rise),
      .push_ready(push_ready),
      .push_data (past[1]),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (head),
      .count     (level)
  );

  assign head_count = head_valid ? head.count : '0;
  assign head_phase = head_valid ? head.phase : '0;
  assign overflow   = rise && !push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_event <= 1'b0;
    end else begin
      evt_event <= rise && push_ready;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("drn_time_event: pop of an empty queue");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
