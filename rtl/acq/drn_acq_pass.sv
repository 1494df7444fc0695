module drn_acq_pass
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    localparam int unsigned LANES = Cfg.num_lanes
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          job_start,
    input  logic            [ PASS_W-1:0] job_passes,
    input  logic            [PHASE_W-1:0] job_tau0,
    input  logic                          add_pass,
    input  logic                          tau0_load,
    input  logic            [PHASE_W-1:0] tau0_value,
    input  logic                          start,
    input  logic                          abort,
    input  logic                          verify,
    input  logic            [        3:0] noncoh,
    input  logic                          result_done,
    input  logic                          result_busy,
    output logic                          done,
    output logic                          stopped,
    output logic                          arm,
    input  logic                          lanes_running,
    output logic                          desc_valid,
    input  logic                          desc_ready,
    output pass_desc_t                    desc,
    output logic                          replay_req_valid,
    input  logic                          replay_req_ready,
    output drn_replay_req_t               replay_req
);

  localparam logic [PHASE_W-1:0] PASS_STEP = PHASE_W'(LANES - PASS_OVERLAP);
  localparam logic [PHASE_W-1:0] PHASES = PHASE_W'(HALF_CHIP_PHASES);

  typedef enum logic [2:0] {
    P_IDLE,
    P_ARM,
    P_PRIME,
    P_REPLAY_REQ,
    P_RUN,
    P_WAIT_RESULTS
  } pass_state_e;

  pass_state_e state;
  logic [PHASE_W-1:0] tau0;
  logic [PASS_W-1:0] passes_total;
  logic [PASS_W-1:0] passes_issued;
  logic [PASS_W-1:0] results_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= P_IDLE;
      tau0 <= '0;
      passes_total <= '0;
      passes_issued <= '0;
      results_seen <= '0;
    end else begin
      if (job_start) begin
        results_seen <= '0;
      end else if (result_done) begin
        results_seen <= results_seen + 1'b1;
      end

      if (job_start) begin
        tau0 <= job_tau0;
        passes_total <= job_passes;
        passes_issued <= '0;
      end else if (add_pass) begin
        passes_total <= passes_issued + PASS_W'(1);
      end

      if (tau0_load) begin
        tau0 <= tau0_value;
      end

      case (state)
        P_IDLE: begin
          if (start) begin
            state <= P_ARM;
          end
        end

        P_ARM: begin
          if (abort) begin
            state <= P_IDLE;
          end else if (!lanes_running && desc_ready) begin
            state <= P_PRIME;
          end
        end

        P_PRIME: begin
          if (lanes_running) begin
            state <= P_REPLAY_REQ;
          end
        end

        P_REPLAY_REQ: begin
          if (replay_req_ready) begin
            passes_issued <= passes_issued + 1'b1;
            state <= P_RUN;
          end
        end

        P_RUN: begin
          if (abort) begin
            state <= P_IDLE;
          end else if (!lanes_running) begin
            if (passes_issued == passes_total) begin
              state <= P_WAIT_RESULTS;
            end else begin
              tau0  <= (tau0 + PASS_STEP >= PHASES) ? tau0 + PASS_STEP - PHASES : tau0 + PASS_STEP;
              state <= P_ARM;
            end
          end
        end

        P_WAIT_RESULTS: begin
          if (abort || done) begin
            state <= P_IDLE;
          end
        end

        default: state <= P_IDLE;
      endcase
    end
  end

  assign done = state == P_WAIT_RESULTS && !abort && results_seen == passes_issued && !result_busy;
  assign stopped = abort && (state == P_ARM || state == P_RUN || state == P_WAIT_RESULTS);

  assign arm = state == P_ARM && !abort && !lanes_running && desc_ready;
  assign desc_valid = arm;
  assign desc = '{kind: verify ? PASS_VERIFY : PASS_SEARCH, tau0: tau0, noncoh: noncoh};

  assign replay_req_valid = state == P_REPLAY_REQ;
  assign replay_req = '{start: SNAP_ADDR_W'(tau0), length: SNAP_ADDR_W'(replay_length(noncoh))};

  function automatic logic [SNAP_ADDR_W-1:0] replay_length(logic [3:0] windows);
    logic [SNAP_ADDR_W-1:0] length;
    length = SNAP_ADDR_W'(LANES - 1);
    for (int unsigned w = 1; w <= MAX_NONCOH; w++) begin
      if (4'(w) <= windows) begin
        length = length + SNAP_ADDR_W'(SNAP_SAMPLES_PER_MS);
      end
    end
    return length;
  endfunction

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_replay_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_req_valid && !replay_req_ready |=> replay_req_valid && $stable(
      replay_req
  ))
  else $error("drn_acq_pass: replay request withdrawn");
  a_desc_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> desc_ready)
  else $error("drn_acq_pass: pass descriptor refused");
  a_results_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) results_seen <= passes_issued)
  else $error("drn_acq_pass: more pass results than passes");
  a_tau0_range :
  assert property (@(posedge clk) disable iff (!rst_n) tau0 < PHASES)
  else $error("drn_acq_pass: pass start out of range");
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == P_IDLE)
  else $error("drn_acq_pass: start while passes run");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
