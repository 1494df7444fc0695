module drn_acq_ctrl
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    localparam int unsigned LANES = Cfg.num_lanes,
    localparam int unsigned LANE_W = $clog2(LANES)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // ages need the count only, and the scale fields of cfg belong to the datapath
    input  drn_tick_t                    tick,
    input  acq_cfg_t                     cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         abort,
    input  logic                         job_valid,
    output logic                         job_pop,
    input  acq_job_t                     job,
    output logic                         cap_req_valid,
    input  logic                         cap_req_ready,
    output drn_cap_req_t                 cap_req,
    output logic                         cap_abort,
    input  logic                         cap_done,
    input  drn_cap_rsp_t                 cap_rsp,
    output logic                         replay_req_valid,
    input  logic                         replay_req_ready,
    output drn_replay_req_t              replay_req,
    output logic                         handover_valid,
    input  logic                         handover_ready,
    output drn_handover_t                handover,
    output logic                         evt_done,
    output logic                         evt_handover,
    output logic                         busy,
    output logic                         result_write,
    output acq_result_t                  result,
    output logic                         search_start,
    output logic                         fill_start,
    output drn_code_t                    fill_code,
    input  logic                         fill_busy,
    output logic                         arm,
    output logic            [       3:0] arm_noncoh,
    output logic                         discard,
    input  logic                         lanes_running,
    input  logic                         lanes_busy,
    output logic                         desc_valid,
    input  logic                         desc_ready,
    output pass_desc_t                   desc,
    output logic                         reader_flush,
    input  logic                         reader_idle,
    output logic                         rd_valid,
    output logic            [LANE_W-1:0] rd_addr,
    output logic            [ BIN_W-1:0] rd_bin,
    input  logic            [CELL_W-1:0] rd_value,
    output logic            [ BIN_W-1:0] rate_bin,
    input  logic signed     [RATE_W-1:0] rate_value,
    input  logic                         ncoh_busy,
    output logic                         detect_clear,
    input  logic                         det_valid,
    input  det_result_t                  det
);

  localparam int unsigned FULL_PASSES = (HALF_CHIP_PHASES + LANES - PASS_OVERLAP - 1) /
      (LANES - PASS_OVERLAP);
  localparam logic [31:0] ALIAS_WORD = 32'(32 * BIN_WORD);
  localparam int unsigned MUL_W = 34;
  localparam int unsigned DRAIN_CYCLES = 15;

  typedef enum logic [5:0] {
    S_IDLE,
    S_FILL_START,
    S_FILL,
    S_CAP_REQ,
    S_CAP_WAIT,
    S_CAP_ABORT,
    S_PROP,
    S_PASSES,
    S_DECIDE,
    S_FREQ,
    S_DWELL_SETUP,
    S_REFINE,
    S_DWELL_DONE,
    S_CHOOSE,
    S_AGE_LOW,
    S_AGE_HIGH,
    S_FINISH,
    S_HANDOVER,
    S_DONE,
    S_DRAIN
  } state_e;

  typedef struct packed {
    logic valid;
    logic [PAIR_W:0] addr;
    logic [PHASE_W-1:0] phase;
    logic [BIN_W-1:0] bin;
    logic [CELL_W-1:0] peak;
    logic [CELL_W-1:0] second;
    logic [CELL_W-1:0] floor;
  } candidate_t;

  typedef struct packed {
    logic pass;
    logic [31:0] freq;
    logic [31:0] doppler;
    logic signed [CODE_FINE_W-1:0] code_fine;
    logic [COUNT_W-1:0] capture_count;
    candidate_t hit;
  } dwell_t;

  state_e state;
  // verilator lint_off UNUSEDSIGNAL
  // a search uses only some fields of its request, the chosen dwell and the refined peak
  acq_job_t job_q;
  logic dwell_mode;
  logic dwell_index;
  logic dwell_count;
  dwell_t dwell[2];
  dwell_t chosen;
  candidate_t refine_hit;
  // verilator lint_on UNUSEDSIGNAL
  candidate_t best;
  logic [31:0] best_freq;
  logic [COUNT_W-1:0] search_count;
  logic [COUNT_W-1:0] capture_count;
  logic count_borrow;
  logic count_fix;
  logic [3:0] noncoh;
  logic fresh;
  logic [31:0] nco;
  logic abort_pending;
  logic [31:0] cycles;
  logic [3:0] drain_count;
  acq_outcome_e outcome;
  logic [31:0] age;
  logic chosen_alias;
  logic [31:0] count_high;
  logic reused;
  logic handed_over_q;
  logic [31:0] dwell_freq;
  drn_ho_status_e handover_status;
  logic record_found;

  // shared sequencer multiplier
  logic signed [MUL_W-1:0] mul_a;
  logic signed [MUL_W-1:0] mul_b;
  logic [2*MUL_W-1:0] mul_p;
  logic signed [2*MUL_W-1:0] product;
  logic [1:0] mul_wait;

  // age of the result
  logic [31:0] age_low;
  logic age_borrow;

  // propagation
  logic [PHASE_W-1:0] prop_phase;
  logic [31:0] prop_freq;
  logic [COUNT_W-1:0] prop_from;
  logic prop_start;
  logic prop_mul_load;
  logic signed [MUL_W-1:0] prop_mul_a;
  logic signed [MUL_W-1:0] prop_mul_b;
  logic prop_first;
  logic prop_done;
  logic prop_too_old;
  logic [PHASE_W-1:0] prop_tau0;

  // passes
  logic pass_start;
  logic pass_done;
  logic pass_stopped;

  // refinement
  logic refine_start;
  logic refine_mul_load;
  logic signed [MUL_W-1:0] refine_mul_a;
  logic signed [MUL_W-1:0] refine_mul_b;
  logic refine_done;
  logic refine_busy;
  logic [31:0] refine_doppler;
  logic [31:0] best_doppler;
  logic signed [CODE_FINE_W-1:0] refine_code_fine;
  logic signed [CODE_FINE_W-1:0] best_code_fine;
  logic search_refine;
  logic refine_wrapped;

  // pass evaluation
  logic eval_busy;
  logic eval_done;
  logic eval_pass;
  pass_kind_e eval_kind;
  logic eval_has_peak;
  logic [CELL_W-1:0] eval_peak;
  logic [PAIR_W:0] eval_addr;
  logic [BIN_W-1:0] eval_bin;
  logic [PHASE_W-1:0] eval_phase;
  logic [CELL_W-1:0] eval_second;
  logic [CELL_W-1:0] eval_floor;

  assign product = signed'(mul_p);

  drn_mult #(
      .A_W(MUL_W),
      .B_W(MUL_W)
  ) u_mult (
      .clk(clk),
      .a  (mul_a),
      .b  (mul_b),
      .p  (mul_p)
  );

  drn_acq_eval u_eval (
      .clk         (clk),
      .rst_n       (rst_n),
      .go          (det_valid && state != S_DRAIN && !abort_pending),
      .det         (det),
      .search_alpha(job_q.req.alpha),
      .search_beta (job_q.req.beta),
      .dwell_alpha (dwell_count ? cfg.edge_alpha : cfg.verify_alpha),
      .busy        (eval_busy),
      .done        (eval_done),
      .pass        (eval_pass),
      .kind        (eval_kind),
      .has_peak    (eval_has_peak),
      .peak        (eval_peak),
      .addr        (eval_addr),
      .bin         (eval_bin),
      .phase       (eval_phase),
      .second      (eval_second),
      .floor       (eval_floor)
  );

  drn_acq_prop #(
      .Cfg  (Cfg),
      .MUL_W(MUL_W)
  ) u_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (prop_start),
      .cancel       (abort_pending),
      .capture_count(capture_count),
      .from_count   (prop_from),
      .freq         (prop_freq),
      .phase        (prop_phase),
      .mul_load     (prop_mul_load),
      .mul_a        (prop_mul_a),
      .mul_b        (prop_mul_b),
      .mul_ready    (mul_wait == '0),
      .product      (product),
      .first        (prop_first),
      .done         (prop_done),
      .too_old      (prop_too_old),
      .tau0         (prop_tau0)
  );

  drn_acq_refine #(
      .Cfg  (Cfg),
      .MUL_W(MUL_W)
  ) u_refine (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (refine_start),
      .addr     (LANE_W'(refine_hit.addr)),
      .wrapped  (refine_wrapped),
      .bin      (refine_hit.bin),
      .peak     (refine_hit.peak),
      .floor    (refine_hit.floor),
      .freq     (nco),
      .rate     (rate_value),
      .drift    (cfg.drift),
      .noncoh   (noncoh),
      .rd_valid (rd_valid),
      .rd_addr  (rd_addr),
      .rd_bin   (rd_bin),
      .rd_value (rd_value),
      .mul_load (refine_mul_load),
      .mul_a    (refine_mul_a),
      .mul_b    (refine_mul_b),
      .mul_ready(mul_wait == '0),
      .product  (mul_p[MUL_W-1:0]),
      .busy     (refine_busy),
      .done     (refine_done),
      .doppler  (refine_doppler),
      .code_fine(refine_code_fine)
  );

  // the pass counters load from the registered job in the cycle after the pop, which
  // keeps them off the path from the queue head through the generation check
  drn_acq_pass #(
      .Cfg(Cfg)
  ) u_pass (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (search_start),
      .job_passes      (job_q.req.full ? PASS_W'(FULL_PASSES) : job_q.req.num_passes),
      .job_tau0        (job_q.req.full ? '0 : job_q.req.start_phase),
      .add_pass        (state == S_DWELL_SETUP),
      .tau0_load       (prop_done && !prop_too_old),
      .tau0_value      (prop_tau0),
      .start           (pass_start),
      .abort           (abort_pending),
      .verify          (dwell_mode),
      .noncoh          (noncoh),
      .result_done     (eval_done),
      .result_busy     (eval_busy),
      .done            (pass_done),
      .stopped         (pass_stopped),
      .arm             (arm),
      .lanes_running   (lanes_running),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc            (desc),
      .replay_req_valid(replay_req_valid),
      .replay_req_ready(replay_req_ready),
      .replay_req      (replay_req)
  );

  // main sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      job_q <= '0;
      dwell_mode <= 1'b0;
      dwell_index <= 1'b0;
      dwell_count <= 1'b0;
      dwell[0] <= '0;
      dwell[1] <= '0;
      chosen <= '0;
      chosen_alias <= 1'b0;
      count_high <= '0;
      reused <= 1'b0;
      best <= '0;
      best_freq <= '0;
      best_doppler <= '0;
      best_code_fine <= '0;
      search_count <= '0;
      capture_count <= '0;
      count_borrow <= 1'b0;
      count_fix <= 1'b0;
      noncoh <= '0;
      fresh <= 1'b0;
      nco <= '0;
      abort_pending <= 1'b0;
      drain_count <= '0;
      outcome <= OUTCOME_NONE;
      age <= '0;
      mul_a <= '0;
      mul_b <= '0;
      mul_wait <= '0;
      age_low <= '0;
      age_borrow <= 1'b0;
      prop_phase <= '0;
      prop_freq <= '0;
      prop_from <= '0;
    end else begin
      if (abort && state != S_IDLE && state != S_HANDOVER && state != S_DONE) begin
        abort_pending <= 1'b1;
      end

      // pass results
      if (eval_done) begin
        if (eval_kind == PASS_SEARCH) begin
          if (eval_pass && (!best.valid || eval_peak > best.peak)) begin
            best <= '{
                valid: 1'b1,
                addr: eval_addr,
                phase: eval_phase,
                bin: eval_bin,
                peak: eval_peak,
                second: eval_second,
                floor: eval_floor
            };
          end
        end else begin
          dwell[dwell_index].pass <= eval_pass;
          dwell[dwell_index].hit <= '{
              valid: eval_has_peak,
              addr: eval_addr,
              phase: eval_phase,
              bin: eval_bin,
              peak: eval_peak,
              second: eval_second,
              floor: eval_floor
          };
        end
      end

      if (refine_done && search_refine) begin
        best_doppler   <= refine_doppler;
        best_code_fine <= refine_code_fine;
      end

      if (mul_wait != '0) begin
        mul_wait <= mul_wait - 1'b1;
      end
      if (prop_mul_load) begin
        mul_a <= prop_mul_a;
        mul_b <= prop_mul_b;
        mul_wait <= 2'd3;
      end
      if (refine_mul_load) begin
        mul_a <= refine_mul_a;
        mul_b <= refine_mul_b;
        mul_wait <= 2'd3;
      end

      case (state)
        S_IDLE: begin
          abort_pending <= 1'b0;
          if (job_valid) begin
            job_q <= job;
            state <= S_FILL_START;
            reused <= 1'b0;
            dwell_mode <= 1'b0;
            dwell_index <= 1'b0;
            dwell_count <= 1'b0;
            dwell[0] <= '0;
            dwell[1] <= '0;
            best <= '0;
            best_doppler <= '0;
            best_code_fine <= '0;
            chosen <= '0;
            chosen_alias <= 1'b0;
            age <= '0;
            noncoh <= job.req.noncoh;
            fresh <= job.req.fresh || job.req.research;
            nco <= job.req.nco_offset + (job.req.research ? '0 : HALF_BIN_WORD);

            // the code RAM holds 10230 chips, and drn_trk may track shorter codes
            if (job.req.research && job.req.code.length != CHIP_W'(CODE_LENGTH)) begin
              outcome <= OUTCOME_REJECTED;
              state   <= S_HANDOVER;
            end
          end
        end

        S_FILL_START: state <= S_FILL;

        S_FILL: begin
          if (!fill_busy) begin
            state <= abort_pending ? S_DRAIN : S_CAP_REQ;
          end
        end

        S_CAP_REQ: begin
          if (cap_req_ready) begin
            state <= abort_pending ? S_CAP_ABORT : S_CAP_WAIT;
          end
        end

        S_CAP_WAIT: begin
          if (cap_done) begin
            if (abort_pending) begin
              state <= S_DRAIN;
            end else begin
              // reference count S - 1, high word fixed in the next cycle
              {count_borrow, capture_count[31:0]} <= {1'b0, cap_rsp.start_count[31:0]} - 33'd1;
              capture_count[COUNT_W-1:32] <= cap_rsp.start_count[COUNT_W-1:32];
              count_fix <= 1'b1;
              if (!dwell_mode) begin
                reused <= cap_rsp.reused;
              end
              if (dwell_mode || job_q.req.research) begin
                state <= S_PROP;
              end else begin
                state <= S_PASSES;
              end
            end
          end else if (abort_pending) begin
            state <= S_CAP_ABORT;
          end
        end

        S_CAP_ABORT: state <= S_DRAIN;

        // phase propagation to the new capture
        S_PROP: begin
          if (prop_first && abort_pending) begin
            state <= S_DRAIN;
          end else if (prop_done) begin
            if (abort_pending) begin
              state <= S_DRAIN;
            end else begin
              state <= prop_too_old ? S_DWELL_DONE : S_PASSES;
            end
          end
        end

        S_PASSES: begin
          if (pass_stopped) begin
            state <= S_DRAIN;
          end else if (pass_done) begin
            state <= dwell_mode ? S_DWELL_DONE : S_DECIDE;
          end
        end

        // candidate frequency F_k = F_c + k x bin, refined at once on a re-search
        // the refinement of the best search pass may still be running
        S_DECIDE: begin
          search_count <= capture_count;
          if (refine_busy) begin
            state <= S_DECIDE;
          end else if (!best.valid) begin
            outcome <= OUTCOME_NOT_FOUND;
            state   <= job_q.req.research ? S_HANDOVER : S_DONE;
          end else if (job_q.req.research) begin
            state <= S_REFINE;
          end else begin
            mul_a <= MUL_W'(signed'(best.bin));
            mul_b <= MUL_W'(BIN_WORD);
            mul_wait <= 2'd3;
            state <= S_FREQ;
          end
        end

        S_FREQ: begin
          if (mul_wait == '0) begin
            best_freq <= nco + 32'(product);
            if (job_q.req.verify) begin
              dwell_mode <= 1'b1;
              dwell_index <= 1'b0;
              dwell_count <= best.bin == 5'd16 || best.bin == 5'd15;
              state <= S_DWELL_SETUP;
            end else begin
              chosen <= '{
                  pass: 1'b1,
                  freq: nco + 32'(product),
                  doppler: best_doppler,
                  code_fine: best_code_fine,
                  capture_count: search_count,
                  hit: best
              };
              outcome <= OUTCOME_FOUND;
              state <= S_AGE_LOW;
            end
          end
        end

        // verification dwell on a fresh capture
        S_DWELL_SETUP: begin
          dwell[dwell_index].freq <= dwell_freq;
          nco <= dwell_freq;
          prop_freq <= dwell_freq;
          prop_phase <= best.phase;
          prop_from <= search_count;
          noncoh <= dwell_count ? cfg.edge_noncoh : job_q.req.noncoh;
          fresh <= 1'b1;
          state <= abort_pending ? S_DRAIN : S_CAP_REQ;
        end

        S_REFINE: begin
          if (refine_done && job_q.req.research) begin
            chosen <= '{
                pass: 1'b1,
                freq: nco,
                doppler: refine_doppler,
                code_fine: refine_code_fine,
                capture_count: capture_count,
                hit: best
            };
            outcome <= OUTCOME_FOUND;
            state <= S_AGE_LOW;
          end else if (refine_done) begin
            dwell[dwell_index].doppler <= refine_doppler;
            dwell[dwell_index].code_fine <= refine_code_fine;
            dwell[dwell_index].capture_count <= capture_count;
            state <= S_CHOOSE;
          end
        end

        S_DWELL_DONE: begin
          if (abort_pending) begin
            state <= S_DRAIN;
          end else if (dwell[dwell_index].pass && !prop_too_old) begin
            state <= S_REFINE;
          end else begin
            dwell[dwell_index].pass <= 1'b0;
            state <= S_CHOOSE;
          end
        end

        S_CHOOSE: begin
          if (dwell_count && !dwell_index) begin
            dwell_index <= 1'b1;
            state <= S_DWELL_SETUP;
          end else if (dwell[0].pass &&
                       (!dwell[1].pass || dwell[0].hit.peak >= dwell[1].hit.peak)) begin
            chosen <= dwell[0];
            chosen_alias <= 1'b0;
            outcome <= OUTCOME_VERIFIED;
            state <= S_AGE_LOW;
          end else if (dwell[1].pass) begin
            chosen <= dwell[1];
            chosen_alias <= 1'b1;
            outcome <= OUTCOME_VERIFIED;
            state <= S_AGE_LOW;
          end else begin
            outcome <= OUTCOME_REJECTED;
            state   <= job_q.req.research ? S_HANDOVER : S_DONE;
          end
        end

        // age of the capture behind the result
        S_AGE_LOW: begin
          {age_borrow, age_low} <= {1'b0, tick.count[31:0]} - {1'b0, chosen.capture_count[31:0]};
          count_high <= tick.count[63:32];
          state <= S_AGE_HIGH;
        end

        S_AGE_HIGH: begin
          age   <= (count_high != chosen.capture_count[63:32] + 32'(age_borrow)) ? '1 : age_low;
          state <= S_FINISH;
        end

        S_FINISH: begin
          if (!job_q.req.handover && !job_q.req.research) begin
            state <= S_DONE;
          end else if (outcome == OUTCOME_FOUND && age > cfg.max_age && !job_q.req.research) begin
            outcome <= OUTCOME_STALE;
            state   <= S_DONE;
          end else begin
            state <= S_HANDOVER;
          end
        end

        S_HANDOVER: begin
          if (handover_ready) begin
            state <= S_DONE;
          end
        end

        S_DONE: state <= S_IDLE;

        S_DRAIN: begin
          outcome <= OUTCOME_ABORTED;
          if (fill_busy || lanes_busy || !reader_idle || ncoh_busy || refine_busy) begin
            drain_count <= 4'(DRAIN_CYCLES);
          end else if (drain_count != '0) begin
            drain_count <= drain_count - 1'b1;
          end else begin
            state <= job_q.req.research ? S_HANDOVER : S_DONE;
          end
        end

        default: state <= S_IDLE;
      endcase

      // an abort seen after the last pass or dwell still ends the search, up to the cycle in
      // which the outcome would be written or its handover offered
      if ((abort || abort_pending) && state inside {S_DECIDE, S_FREQ, S_CHOOSE, S_AGE_LOW,
                                                     S_AGE_HIGH, S_FINISH}) begin
        state <= S_DRAIN;
      end

      if (count_fix) begin
        capture_count[COUNT_W-1:32] <= capture_count[COUNT_W-1:32] - 32'(count_borrow);
        count_fix <= 1'b0;
      end

      // a re-search is propagated from its own phase and frequency
      if (state == S_IDLE && job_valid) begin
        prop_freq  <= job.req.nco_offset;
        prop_phase <= job.req.start_phase;
        prop_from  <= job.phase_count;
      end
    end
  end

  // the second dwell of an edge bin looks at the other alias, 20 kHz away
  always_comb begin
    if (!dwell_index) begin
      dwell_freq = best_freq;
    end else if (best.bin == 5'd16) begin
      dwell_freq = best_freq + ALIAS_WORD;
    end else begin
      dwell_freq = best_freq - ALIAS_WORD;
    end
  end

  assign job_pop = state == S_IDLE && job_valid;
  // a host search refines each pass that becomes the best one at once, because the next pass
  // overwrites its cells, and the read-back falls in the gap before its first transform
  assign search_refine = !dwell_mode && !job_q.req.research;
  assign refine_start = (state == S_PASSES && search_refine && eval_done &&
                         eval_kind == PASS_SEARCH && eval_pass &&
                         (!best.valid || eval_peak > best.peak) && !abort_pending) ||
      (state == S_DWELL_DONE && !abort_pending && dwell[dwell_index].pass && !prop_too_old) ||
      (state == S_DECIDE && best.valid && job_q.req.research && !abort && !abort_pending);
  assign refine_hit = dwell_mode ? dwell[dwell_index].hit : best;
  assign rate_bin = refine_hit.bin;
  // phase (tau0 + a) mod 20460 falls below a only when the pass wrapped before the cell
  assign refine_wrapped = refine_hit.phase < PHASE_W'(refine_hit.addr);
  assign prop_start = state == S_CAP_WAIT && cap_done && !abort_pending &&
      (dwell_mode || job_q.req.research);
  assign pass_start = (state == S_CAP_WAIT && cap_done && !abort_pending &&
                       !(dwell_mode || job_q.req.research)) ||
      (state == S_PROP && prop_done && !abort_pending && !prop_too_old);
  assign busy = state != S_IDLE;
  assign search_start = state == S_FILL_START;
  assign fill_start = state == S_FILL_START;
  assign fill_code = job_q.req.code;
  assign detect_clear = state == S_FILL_START || state == S_DRAIN;
  assign reader_flush = state == S_DRAIN;
  assign discard = state == S_DRAIN;

  assign arm_noncoh = noncoh;

  // handshakes
  assign cap_req_valid = state == S_CAP_REQ;
  assign cap_req = '{
          input_sel: job_q.req.input_sel,
          prn: job_q.req.prn,
          noncoh: noncoh,
          nco_offset: nco,
          fresh: fresh
      };
  assign cap_abort = state == S_CAP_ABORT;

  // a re-search that ends without a satellite still returns its channel to drn_trk
  always_comb begin
    case (outcome)
      OUTCOME_NOT_FOUND: handover_status = HO_NOT_FOUND;
      OUTCOME_REJECTED: handover_status = HO_REJECTED;
      OUTCOME_ABORTED: handover_status = HO_ABORTED;
      default: handover_status = HO_FOUND;
    endcase
  end

  assign handover_valid = state == S_HANDOVER;
  // an abort can come after a candidate was chosen, so a failed record masks it
  assign record_found = handover_status == HO_FOUND;
  assign handover = '{
          status: handover_status,
          channel: job_q.req.channel,
          gen: job_q.req.gen,
          input_sel: job_q.req.input_sel,
          prn: job_q.req.prn,
          code: job_q.req.code,
          code_phase: record_found ? chosen.hit.phase : '0,
          code_fine: record_found ? chosen.code_fine : '0,
          doppler: record_found ? chosen.doppler : '0,
          capture_count: record_found ? chosen.capture_count : '0,
          age: record_found ? age : '0,
          peak: record_found ? 32'(chosen.hit.peak) : '0,
          second: record_found ? 32'(chosen.hit.second) : '0,
          floor: record_found ? 32'(chosen.hit.floor) : '0
      };
  assign evt_handover = state == S_HANDOVER && handover_ready && handover_status == HO_FOUND;
  assign evt_done = state == S_DONE;

  // search cycles, capture waits and the handover wait excluded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles <= '0;
    end else if (state == S_IDLE) begin
      cycles <= job_valid ? 32'd1 : '0;
    end else if (state != S_CAP_REQ && state != S_CAP_WAIT && state != S_HANDOVER &&
                 cycles != '1) begin
      cycles <= cycles + 1'b1;
    end
  end

  assign result_write = state == S_DONE;
  assign result = '{
          outcome: outcome,
          edge_alias: outcome == OUTCOME_VERIFIED && chosen_alias,
          reused: reused,
          handed_over: handed_over_q,
          research: job_q.req.research,
          prn: job_q.req.prn,
          channel: job_q.req.channel,
          phase: chosen.hit.phase,
          code_fine: chosen.code_fine,
          doppler: chosen.doppler,
          peak: chosen.hit.peak,
          second: chosen.hit.second,
          floor: chosen.hit.floor,
          capture_count: chosen.capture_count,
          age: age,
          cycles: cycles
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_over_q <= 1'b0;
    end else if (state == S_IDLE) begin
      handed_over_q <= 1'b0;
    end else if (evt_handover) begin
      handed_over_q <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_cap_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_req_valid && !cap_req_ready |=> cap_req_valid && $stable(
      cap_req
  ))
  else $error("drn_acq_ctrl: capture request withdrawn");
  a_handover_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      handover_valid && !handover_ready |=> handover_valid && $stable(
      handover
  ))
  else $error("drn_acq_ctrl: handover withdrawn");
  // cap_done may meet the cap_abort of an abort seen two cycles earlier, and is then ignored
  a_cap_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_done |-> state == S_CAP_WAIT || state == S_CAP_ABORT)
  else $error("drn_acq_ctrl: capture done without a capture");
  // the bin rates of a capture serve its windows and the refinement of its winning cell
  a_rates_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_req_valid |-> reader_idle && !lanes_busy && !ncoh_busy && !eval_busy && !refine_busy)
  else $error("drn_acq_ctrl: capture request while the previous capture's rates are in use");
  a_count_settled :
  assert property (@(posedge clk) disable iff (!rst_n) prop_first |=> !count_fix)
  else $error("drn_acq_ctrl: propagation read the reference count before its high word");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
