module drn_trk_lock
  import drn_pkg::*;
  import drn_trk_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // filter shifts, thresholds and counts only
    input trk_cfg_t cfg,
    // the counters and the update count only
    input trk_state_t st,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic phase_lock_q,
    input logic pl_ok,
    input logic pl_hold,
    input logic signed [FLL_AVG_W+1:0] fl_avg,
    input logic [CN0_W-1:0] cn0,
    output logic [PL_COUNT_W-1:0] pl_count_next,
    output logic [FL_COUNT_W-1:0] fl_count_next,
    output logic [CL_COUNT_W-1:0] cl_count_next,
    output logic [CL_COUNT_W-1:0] cl_limit,
    output logic phase_lock_next,
    output logic [PULL_COUNT_W-1:0] pull_count_next,
    output logic held_next,
    output logic false_lock,
    output logic cn0_high
);

  always_comb begin
    logic bias;
    logic signed [FLL_AVG_W+1:0] fl_magnitude;
    logic settled;
    logic [PL_COUNT_W-1:0] pl_count;

    // declared after a run of pl_ok, kept while pl_hold wins on balance
    pl_count = (st.pl_count > cfg.pl_confirm) ? cfg.pl_confirm : st.pl_count;
    if (phase_lock_q ? pl_hold : pl_ok) begin
      pl_count_next = (pl_count == cfg.pl_confirm) ? pl_count : pl_count + 1'b1;
    end else if (!phase_lock_q || pl_count == '0) begin
      pl_count_next = '0;
    end else begin
      pl_count_next = pl_count - 1'b1;
    end

    fl_magnitude = (fl_avg < 0) ? -fl_avg : fl_avg;
    bias = phase_lock_q && fl_magnitude > (FLL_AVG_W + 2)'(cfg.fl_thresh);
    if (!bias) begin
      fl_count_next = '0;
    end else if (st.fl_count == '1) begin
      fl_count_next = st.fl_count;
    end else begin
      fl_count_next = st.fl_count + 1'b1;
    end
    false_lock = cfg.fl_confirm != '0 && fl_count_next == cfg.fl_confirm;
    if (false_lock) begin
      fl_count_next = '0;
      pl_count_next = '0;
    end

    if (pl_count_next == cfg.pl_confirm) begin
      phase_lock_next = 1'b1;
    end else if (pl_count_next == '0) begin
      phase_lock_next = 1'b0;
    end else begin
      phase_lock_next = phase_lock_q;
    end

    held_next = st.held || phase_lock_next;
    if (st.held || st.pull_count == '1) begin
      pull_count_next = st.pull_count;
    end else begin
      pull_count_next = st.pull_count + 1'b1;
    end

    // averages primed from one dump need 2^(CN0_K+1) updates before they are trusted
    settled  = (UPDATE_COUNT_W + 1)'(st.updates) >= settle_limit(cfg.cn0_k);
    cn0_high = cn0 >= cfg.cl_thresh && settled;
    cl_limit = (cfg.cl_limit == '0) ? CL_COUNT_W'(1) : cfg.cl_limit;
    if (cn0_high || !settled) begin
      cl_count_next = '0;
    end else if (st.cl_count == '1) begin
      cl_count_next = st.cl_count;
    end else begin
      cl_count_next = st.cl_count + 1'b1;
    end
  end

endmodule
