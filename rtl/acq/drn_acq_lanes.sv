module drn_acq_lanes
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    localparam int unsigned LANES = Cfg.num_lanes,
    localparam int unsigned WORD_GROUPS = LANES / LANES_PER_WORD,
    localparam int unsigned GROUP_W = $clog2(WORD_GROUPS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               search_start,
    input  logic                               arm,
    input  logic             [            3:0] arm_noncoh,
    input  logic                               discard,
    output logic                               running,
    output logic                               busy,
    input  logic             [            2:0] partial_shift,
    output logic                               code_rd_en,
    output logic             [CODE_ADDR_W-1:0] code_rd_addr,
    input  logic             [CODE_WORD_W-1:0] code_rd_data,
    input  logic                               replay_valid,
    input  drn_snap_sample_t                   replay_sample,
    output logic                               wr_valid,
    output logic             [PART_SLOT_W-1:0] wr_slot,
    output logic             [    GROUP_W-1:0] wr_group,
    output logic             [     WORD_W-1:0] wr_data,
    output logic                               wr_window_end
);

  localparam int unsigned PERIOD = PARTIAL_SAMPLES;
  localparam int unsigned POS_W = $clog2(PERIOD);
  localparam int unsigned MUX_GROUPS = LANES / 32;
  localparam int unsigned MUX_SEL_W = $clog2(MUX_GROUPS);
  localparam int unsigned LAST_CHIP = CODE_LENGTH - 1;
  localparam bit TWO_DUMPS = LANES > PERIOD;

  typedef logic signed [LANE_ACC_W-1:0] acc_t;
  typedef logic signed [PART_W-1:0] part_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PRIME,
    ST_PRIME_NEXT,
    ST_RUN
  } state_e;

  typedef struct packed {
    logic valid;
    logic [POS_W-1:0] lane;
    logic [PART_SLOT_W-1:0] slot;
  } dump_t;

  state_e state;
  logic [3:0] noncoh;
  logic pass_half;

  // replay position
  logic [CHIP_W-1:0] chip;
  logic half;
  logic [3:0] ms_count;
  logic [POS_W-1:0] start_pos;
  logic [POS_W-1:0] dump_lane;
  logic dump_on;
  logic [4:0] part_in_window;
  logic [3:0] dump_window;
  logic window_half;
  logic [PART_SLOT_W-1:0] prev_slot;
  logic sample_in;
  logic last_sample;
  logic [PART_SLOT_W-1:0] cur_slot;

  // code prefetch
  logic [CODE_WORD_W-1:0] code_cur;
  logic [CODE_WORD_W-1:0] code_next;
  logic [CODE_ADDR_W-1:0] next_word;
  logic next_pending;
  logic word_switch;
  logic code_bit;

  // lanes
  logic [LANES-1:0] taps;
  logic acc_en;
  logic [1:0] sample_i_q;
  logic [1:0] sample_q_q;
  logic [POS_W-1:0] start_pos_q;
  acc_t [LANES-1:0] acc_i;  // packed so that synthesis keeps flops and infers no RAM
  acc_t [LANES-1:0] acc_q;
  logic signed [3:0] level_i;
  logic signed [3:0] level_q;

  // dump pipeline
  dump_t dump_a;
  dump_t dump_b;
  dump_t dump_c;
  dump_t dump_d;
  dump_t extra_a;
  dump_t extra_b;
  dump_t extra_c;
  // verilator lint_off UNUSEDSIGNAL
  // the extra dump is always lane L - 1, so its lane field is not read at the end
  dump_t extra_d;
  // verilator lint_on UNUSEDSIGNAL
  acc_t group_i[MUX_GROUPS];
  acc_t group_q[MUX_GROUPS];
  acc_t extra_i;
  acc_t extra_q;
  part_t part_i;
  part_t part_q;
  part_t extra_part_i;
  part_t extra_part_q;
  logic [LANES_PER_WORD-2:0][2*PART_W-1:0] gather;

  function automatic logic lane_exists(logic [POS_W-1:0] lane);
    return LANES >= PERIOD || int'(lane) < LANES;
  endfunction

  assign sample_in = state == ST_RUN && replay_valid;
  assign last_sample = ms_count == noncoh && chip == CHIP_W'(LANES / 2 - 1) && !half;
  assign running = state == ST_RUN;
  assign busy = state != ST_IDLE || acc_en || dump_b.valid || dump_c.valid || dump_d.valid ||
      extra_b.valid || extra_c.valid || extra_d.valid || wr_valid;
  assign cur_slot = window_half ? PART_SLOT_W'(part_in_window + 5'd20) :
      PART_SLOT_W'(part_in_window);
  assign code_bit = code_cur[chip[3:0]];
  assign word_switch = sample_in && half && (chip[3:0] == 4'hF || chip == CHIP_W'(LAST_CHIP));

  // pass control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      noncoh <= '0;
      pass_half <= 1'b0;
    end else begin
      if (search_start) begin
        pass_half <= 1'b0;
      end
      case (state)
        ST_IDLE: begin
          if (arm) begin
            state <= ST_PRIME;
            noncoh <= arm_noncoh;
            pass_half <= pass_half ^ arm_noncoh[0];
          end
        end
        ST_PRIME: state <= ST_PRIME_NEXT;
        ST_PRIME_NEXT: state <= ST_RUN;
        default: begin
          if (sample_in && last_sample) begin
            state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // replay counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip <= '0;
      half <= 1'b0;
      ms_count <= '0;
      start_pos <= '0;
      dump_lane <= '0;
      dump_on <= 1'b0;
      part_in_window <= '0;
      dump_window <= '0;
      window_half <= 1'b0;
      prev_slot <= '0;
    end else if (state == ST_IDLE && arm) begin
      chip <= '0;
      half <= 1'b0;
      ms_count <= '0;
      start_pos <= '0;
      dump_lane <= POS_W'(1);
      dump_on <= 1'b0;
      part_in_window <= '0;
      dump_window <= '0;
      window_half <= pass_half;
    end else if (sample_in) begin
      half <= !half;
      if (half) begin
        if (chip == CHIP_W'(LAST_CHIP)) begin
          chip <= '0;
          ms_count <= ms_count + 1'b1;
        end else begin
          chip <= chip + 1'b1;
        end
      end
      start_pos <= (start_pos == POS_W'(PERIOD - 1)) ? '0 : start_pos + 1'b1;
      dump_lane <= (dump_lane == POS_W'(PERIOD - 1)) ? '0 : dump_lane + 1'b1;
      if (dump_lane == POS_W'(PERIOD - 1)) begin
        dump_on <= 1'b1;
        if (dump_on) begin
          prev_slot <= cur_slot;
          if (part_in_window == 5'(WINDOW_PARTIALS - 1)) begin
            part_in_window <= '0;
            window_half <= !window_half;
            dump_window <= dump_window + 1'b1;
          end else begin
            part_in_window <= part_in_window + 1'b1;
          end
        end
      end
    end
  end

  // code words, one ahead of the tap input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_word <= '0;
      next_pending <= 1'b0;
    end else begin
      next_pending <= 1'b0;
      if (state == ST_IDLE && arm) begin
        next_word <= '0;
      end else if (state == ST_PRIME) begin
        next_word <= CODE_ADDR_W'(1);
      end else if (word_switch) begin
        next_word <= (next_word == CODE_ADDR_W'(CODE_WORDS - 1)) ? '0 : next_word + 1'b1;
        next_pending <= 1'b1;
      end
    end
  end

  always_comb begin
    code_rd_en   = 1'b0;
    code_rd_addr = next_word;
    if (state == ST_IDLE && arm) begin
      code_rd_en   = 1'b1;
      code_rd_addr = '0;
    end else if (state == ST_PRIME) begin
      code_rd_en   = 1'b1;
      code_rd_addr = CODE_ADDR_W'(1);
    end else if (word_switch) begin
      code_rd_en   = 1'b1;
      code_rd_addr = (next_word == CODE_ADDR_W'(CODE_WORDS - 1)) ? '0 : next_word + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_PRIME) begin
      code_cur <= code_rd_data;
    end else if (word_switch) begin
      code_cur <= code_next;
    end
    if (state == ST_PRIME_NEXT || next_pending) begin
      code_next <= code_rd_data;
    end
  end

  // tap line and sample register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_en  <= 1'b0;
      dump_a  <= '0;
      extra_a <= '0;
    end else begin
      acc_en  <= sample_in;
      dump_a  <= '0;
      extra_a <= '0;
      if (sample_in && !discard) begin
        dump_a <= '{
            valid: dump_on && lane_exists(dump_lane) && dump_window < noncoh,
            lane: dump_lane,
            slot: cur_slot
        };
        if (TWO_DUMPS) begin
          extra_a <= '{
              valid: dump_on && dump_lane == '0 && (part_in_window != '0 || dump_window != '0),
              lane: POS_W'(PERIOD - 1),
              slot: prev_slot
          };
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sample_in) begin
      taps <= {taps[LANES-2:0], code_bit};
      sample_i_q <= replay_sample.i;
      sample_q_q <= replay_sample.q;
      start_pos_q <= start_pos;
    end
  end

  // codes 10, 11, 00, 01 are the levels -3, -1, +1, +3
  assign level_i = 4'(signed'({sample_i_q, 1'b1}));
  assign level_q = 4'(signed'({sample_q_q, 1'b1}));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic start;
    assign start = start_pos_q == POS_W'(lane % PERIOD);

    always_ff @(posedge clk) begin
      if (acc_en) begin
        acc_i[lane] <= (start ? acc_t'(0) : acc_i[lane]) +
            (taps[lane] ? -acc_t'(level_i) : acc_t'(level_i));
        acc_q[lane] <= (start ? acc_t'(0) : acc_q[lane]) +
            (taps[lane] ? -acc_t'(level_q) : acc_t'(level_q));
      end
    end
  end

  // select the closing lane in two register stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_b  <= '0;
      dump_c  <= '0;
      dump_d  <= '0;
      extra_b <= '0;
      extra_c <= '0;
      extra_d <= '0;
    end else begin
      dump_b  <= dump_a;
      dump_c  <= dump_b;
      dump_d  <= dump_c;
      extra_b <= extra_a;
      extra_c <= extra_b;
      extra_d <= extra_c;
    end
  end

  always_ff @(posedge clk) begin
    if (dump_b.valid) begin
      for (int unsigned g = 0; g < MUX_GROUPS; g++) begin
        group_i[g] <= acc_i[g*32+int'(dump_b.lane[4:0])];
        group_q[g] <= acc_q[g*32+int'(dump_b.lane[4:0])];
      end
    end
    if (extra_b.valid) begin
      extra_i <= acc_i[LANES-1];
      extra_q <= acc_q[LANES-1];
    end
  end

  function automatic part_t scale(acc_t value, logic [2:0] shift);
    typedef logic signed [LANE_ACC_W:0] wide_t;
    localparam wide_t PartMax = wide_t'(127);
    localparam wide_t PartMin = wide_t'(-128);
    wide_t rounded;
    wide_t shifted;
    part_t result;
    rounded = wide_t'(value);
    if (shift != '0) begin
      rounded = rounded + (wide_t'(1) <<< (shift - 1'b1));
    end
    shifted = rounded >>> shift;
    if (shifted > PartMax) begin
      result = part_t'(PartMax);
    end else if (shifted < PartMin) begin
      result = part_t'(PartMin);
    end else begin
      result = part_t'(shifted);
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (dump_c.valid) begin
      part_i <= scale(group_i[MUX_SEL_W'(dump_c.lane>>5)], partial_shift);
      part_q <= scale(group_q[MUX_SEL_W'(dump_c.lane>>5)], partial_shift);
    end
    if (extra_c.valid) begin
      extra_part_i <= scale(extra_i, partial_shift);
      extra_part_q <= scale(extra_q, partial_shift);
    end
  end

  // gather sixteen lanes per word. Lane L - 1 closes its word in the cycle in which
  // lane 0 opens the next one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= extra_d.valid || (dump_d.valid && dump_d.lane[3:0] == 4'hF);
    end
  end

  always_ff @(posedge clk) begin
    if (dump_d.valid && dump_d.lane[3:0] != 4'hF) begin
      gather[dump_d.lane[3:0]] <= {part_q, part_i};
    end
    if (extra_d.valid) begin
      wr_data <= {extra_part_q, extra_part_i, gather};
      wr_slot <= extra_d.slot;
      wr_group <= GROUP_W'(WORD_GROUPS - 1);
      wr_window_end <= extra_d.slot == PART_SLOT_W'(19) || extra_d.slot == PART_SLOT_W'(39);
    end else if (dump_d.valid && dump_d.lane[3:0] == 4'hF) begin
      wr_data <= {part_q, part_i, gather};
      wr_slot <= dump_d.slot;
      wr_group <= GROUP_W'(dump_d.lane >> 4);
      wr_window_end <= dump_d.slot == PART_SLOT_W'(19) || dump_d.slot == PART_SLOT_W'(39);
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_arm_idle :
  assert property (@(posedge clk) disable iff (!rst_n) arm |-> state == ST_IDLE)
  else $error("drn_acq_lanes: arm while a pass runs");
  a_noncoh_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm |-> arm_noncoh != '0 && arm_noncoh <= 4'(MAX_NONCOH))
  else $error("drn_acq_lanes: noncoherent count out of range");
  a_no_stray_sample :
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid |-> state == ST_RUN)
  else $error("drn_acq_lanes: replay sample outside a pass");
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      extra_d.valid |-> !(dump_d.valid && dump_d.lane[3:0] == 4'hF))
  else $error("drn_acq_lanes: two partial words closed in one cycle");
  a_extra_with_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) extra_a.valid |-> dump_a.lane == '0)
  else $error("drn_acq_lanes: lane L-1 dump outside the lane 0 cycle");
  a_discard_held :
  assert property (@(posedge clk) disable iff (!rst_n) discard && busy |=> discard)
  else $error("drn_acq_lanes: discard dropped while a discarded pass still runs");
  a_prefetch_ready :
  assert property (@(posedge clk) disable iff (!rst_n) word_switch |-> !next_pending)
  else $error("drn_acq_lanes: code word needed before its prefetch arrived");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
