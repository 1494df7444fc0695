module drn_snap
  import drn_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input drn_tick_t tick,
    input logic [Cfg.num_inputs-1:0] snap_valid,
    input drn_snap_sample_t [Cfg.num_inputs-1:0] snap_sample,
    input logic [Cfg.num_inputs-1:0] if_write = '0,
    output drn_cap_ctl_t cap_ctl,
    input logic cap_req_valid,
    output logic cap_req_ready,
    input drn_cap_req_t cap_req,
    input logic cap_abort,
    output logic cap_done,
    output drn_cap_rsp_t cap_rsp,
    input logic replay_req_valid,
    output logic replay_req_ready,
    input drn_replay_req_t replay_req,
    output logic replay_valid,
    output drn_snap_sample_t replay_sample,
    input drn_reg_req_t reg_req,
    output drn_reg_rsp_t reg_rsp
);

  localparam int unsigned NUM_INPUTS = Cfg.num_inputs;
  localparam int unsigned BANKS = 14;
  localparam int unsigned BANK_WORDS = 256;
  localparam int unsigned LANES = 64;
  localparam int unsigned WORDS = BANKS * BANK_WORDS;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned SAMPLE_W = $bits(drn_snap_sample_t);
  localparam int unsigned WORD_W = LANES * SAMPLE_W;
  localparam int unsigned MAX_NONCOH = 10;
  localparam int unsigned PRNS = 1 << PRN_W;
  localparam logic [31:0] MAX_AGE_RESET = 32'(SAMPLES_PER_MS * 500);
  localparam logic [31:0] ID_VALUE = 32'hD7A0_0000 | 32'(int'(REGION_SNAP));
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // register offsets
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_MAX_AGE = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_START_LO = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_START_HI = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_NCO = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] REG_LENGTH = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_AGE = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_PRN_LO = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_PRN_HI = 12'h02C;
  localparam logic [REG_ADDR_W-1:0] REG_CAPTURES = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_REUSES = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_ABORTS = 12'h038;

  // capture length in snapshot samples for N = 0 .. 10
  typedef logic [SNAP_ADDR_W-1:0] length_table_t[MAX_NONCOH+1];

  function automatic length_table_t make_lengths();
    length_table_t table_value;
    for (int unsigned n = 0; n <= MAX_NONCOH; n++) begin
      table_value[n] = SNAP_ADDR_W'((n + 1) * SNAP_SAMPLES_PER_MS + PARTIAL_SAMPLES);
    end
    return table_value;
  endfunction

  localparam length_table_t LENGTHS = make_lengths();

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DECIDE,
    ST_RESOLVE,
    ST_ARM,
    ST_CAPTURE,
    ST_FINISH
  } state_e;

  // capture description
  typedef struct packed {
    logic valid;
    logic [INPUT_W-1:0] input_sel;
    logic [3:0] noncoh;
    logic [SNAP_ADDR_W-1:0] length;
    logic [31:0] nco_offset;
    logic [COUNT_W-1:0] start;
  } desc_t;

  state_e state;
  logic running;
  drn_cap_req_t request;
  logic [INPUT_W-1:0] request_input;
  logic [3:0] request_noncoh;
  desc_t desc;
  logic [PRNS-1:0] prn_map;
  logic [31:0] age;
  logic [31:0] max_age;
  logic reuse;
  logic invalidate;
  logic [(1<<INPUT_W)-1:0] if_write_by_input;
  logic if_write_desc;
  logic if_write_request;
  logic stale_if;

  logic [(1<<INPUT_W)-1:0] valid_by_input;
  drn_snap_sample_t [(1<<INPUT_W)-1:0] sample_by_input;
  logic capture_take;
  logic sample_valid;
  drn_snap_sample_t sample;
  logic [SNAP_ADDR_W-1:0] captured;
  logic [WORD_ADDR_W-1:0] capture_word;
  logic [WORD_W-1:0] word_buffer;
  logic write_word;
  logic [WORD_ADDR_W-1:0] write_addr;
  logic last_sample;
  logic [WORD_ADDR_W-1:0] last_word;
  logic preload_rd;
  logic preload_fill;
  logic mem_rd_en;
  logic [WORD_ADDR_W-1:0] mem_rd_word;
  logic mem_rd_valid;

  logic replay_start;
  logic replay_busy;
  logic rd_en;
  logic [WORD_ADDR_W-1:0] rd_word;
  logic rd_valid;
  logic [WORD_W-1:0] rd_data;

  logic count_capture;
  logic count_reuse;
  logic [31:0] captures;
  logic [31:0] reuses;
  logic [31:0] aborts;

  logic reg_pending;
  logic reg_write;
  logic [REG_ADDR_W-1:0] reg_addr;
  logic [31:0] read_data;
  logic read_hit;
  logic write_ok;
  logic write_hit;

  // an input the build lacks is replaced by input 0
  assign request_input = (int'(cap_req.input_sel) < NUM_INPUTS) ? cap_req.input_sel : '0;
  assign request_noncoh = (cap_req.noncoh > 4'(MAX_NONCOH)) ? 4'(MAX_NONCOH) : cap_req.noncoh;

  // capture and replay share the RAM port and never overlap, so a request waits for the
  // other activity to end, and a capture request wins a tie with a replay request
  assign cap_req_ready = running && state == ST_IDLE && !replay_busy && !cap_abort;
  assign replay_req_ready = running && state == ST_IDLE && !replay_busy && !cap_abort
      && !cap_req_valid;
  assign replay_start = replay_req_valid && replay_req_ready;

  // no request is taken in reset or in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // start pulse to the front ends on the tick of the first sample
  assign cap_ctl = '{
          start: state == ST_ARM && tick.valid,
          input_sel: request.input_sel,
          nco_offset: request.nco_offset
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      request <= '0;
      desc <= '0;
      prn_map <= '0;
      reuse <= 1'b0;
      stale_if <= 1'b0;
      cap_done <= 1'b0;
      cap_rsp <= '0;
    end else begin
      cap_done <= 1'b0;
      if (cap_abort) begin
        state <= ST_IDLE;
        desc <= '0;
        prn_map <= '0;
      end else begin
        if (invalidate || if_write_desc) begin
          desc <= '0;
          prn_map <= '0;
        end
        unique case (state)
          ST_IDLE: begin
            if (cap_req_valid && cap_req_ready) begin
              request <= cap_req;
              request.input_sel <= request_input;
              request.noncoh <= request_noncoh;
              state <= ST_DECIDE;
            end
          end
          ST_DECIDE: begin
            reuse <= desc.valid && !request.fresh && desc.input_sel == request.input_sel
                && desc.nco_offset == request.nco_offset && desc.noncoh >= request.noncoh
                && age <= max_age && !prn_map[request.prn] && !if_write_request;
            state <= ST_RESOLVE;
          end
          ST_RESOLVE: begin
            stale_if <= 1'b0;
            if (reuse && !if_write_request) begin
              prn_map[request.prn] <= 1'b1;
              cap_done <= 1'b1;
              cap_rsp <= '{reused: 1'b1, start_count: desc.start};
              state <= ST_IDLE;
            end else begin
              desc <= '0;
              prn_map <= '0;
              state <= ST_ARM;
            end
          end
          ST_ARM: begin
            if (if_write_request) begin
              stale_if <= 1'b1;
            end
            if (tick.valid) begin
              desc.input_sel <= request.input_sel;
              desc.noncoh <= request.noncoh;
              desc.length <= LENGTHS[request.noncoh];
              desc.nco_offset <= request.nco_offset;
              desc.start <= tick.count;
              prn_map[request.prn] <= 1'b1;
              state <= ST_CAPTURE;
            end
          end
          ST_CAPTURE: begin
            if (if_write_request) begin
              stale_if <= 1'b1;
            end
            if (capture_take && last_sample) begin
              state <= ST_FINISH;
            end
          end
          ST_FINISH: begin
            if (if_write_request) begin
              stale_if <= 1'b1;
            end
            if (!write_word) begin
              desc.valid <= !stale_if && !if_write_request;
              if (stale_if || if_write_request) begin
                prn_map <= '0;
              end
              cap_done <= 1'b1;
              cap_rsp <= '{reused: 1'b0, start_count: desc.start};
              state <= ST_IDLE;
            end
          end
          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  // age of the description in samples, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
    end else if (state == ST_ARM && tick.valid) begin
      age <= '0;
    end else if (tick.valid && age != '1) begin
      age <= age + 1'b1;
    end
  end

  // sample packing, 64 to a word
  always_comb begin
    valid_by_input  = '0;
    sample_by_input = '0;
    for (int unsigned n = 0; n < NUM_INPUTS; n++) begin
      valid_by_input[n]  = snap_valid[n];
      sample_by_input[n] = snap_sample[n];
    end
  end

  // an IF write of the stored or requested input ends reuse of its samples
  always_comb begin
    if_write_by_input = '0;
    for (int unsigned n = 0; n < NUM_INPUTS; n++) begin
      if_write_by_input[n] = if_write[n];
    end
  end

  assign if_write_desc = desc.valid && if_write_by_input[desc.input_sel];
  assign if_write_request = if_write_by_input[request.input_sel];

  assign sample_valid = valid_by_input[request.input_sel];
  assign sample = sample_by_input[request.input_sel];
  assign capture_take = state == ST_CAPTURE && sample_valid && !cap_abort;
  assign last_sample = captured == desc.length - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured <= '0;
      capture_word <= '0;
      write_word <= 1'b0;
      write_addr <= '0;
    end else begin
      write_word <= 1'b0;
      if (state == ST_ARM) begin
        captured <= '0;
        capture_word <= '0;
      end else if (capture_take) begin
        captured <= captured + 1'b1;
        if (captured[LANE_W-1:0] == LANE_W'(LANES - 1) || last_sample) begin
          write_word   <= 1'b1;
          write_addr   <= capture_word;
          capture_word <= capture_word + 1'b1;
        end
      end
    end
  end

  // the RAM has no write mask, so the last word is read back before its first sample
  // arrives and its lanes past the capture's end are written with their old contents
  assign last_word = WORD_ADDR_W'((desc.length - 1'b1) >> LANE_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_rd   <= 1'b0;
      preload_fill <= 1'b0;
    end else begin
      preload_rd   <= state == ST_CAPTURE && write_word && capture_word == last_word && !cap_abort;
      preload_fill <= preload_rd;
    end
  end

  // a sample taken in the fill cycle lands on top of the read-back word
  always_ff @(posedge clk) begin
    if (preload_fill) begin
      word_buffer <= rd_data;
    end
    if (capture_take) begin
      word_buffer[captured[LANE_W-1:0]*SAMPLE_W+:SAMPLE_W] <= sample;
    end
  end

  assign mem_rd_en   = rd_en || preload_rd;
  assign mem_rd_word = preload_rd ? last_word : rd_word;

  drn_snap_mem #(
      .BANKS     (BANKS),
      .BANK_WORDS(BANK_WORDS),
      .WORD_W    (WORD_W)
  ) u_mem (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (write_word),
      .wr_word (write_addr),
      .wr_data (word_buffer),
      .rd_en   (mem_rd_en),
      .rd_word (mem_rd_word),
      .rd_valid(mem_rd_valid),
      .rd_data (rd_data)
  );

  // replay
  assign rd_valid = mem_rd_valid && !preload_fill;

  drn_snap_replay #(
      .WORDS(WORDS),
      .LANES(LANES)
  ) u_replay (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (replay_start),
      .req          (replay_req),
      .abort        (cap_abort),
      .busy         (replay_busy),
      .rd_en        (rd_en),
      .rd_word      (rd_word),
      .rd_valid     (rd_valid),
      .rd_data      (rd_data),
      .replay_valid (replay_valid),
      .replay_sample(replay_sample)
  );

  // counters, cleared by a write that keeps an event of the same cycle
  assign count_capture = state == ST_FINISH && !write_word && !cap_abort;
  assign count_reuse   = state == ST_RESOLVE && reuse && !if_write_request && !cap_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captures <= '0;
      reuses   <= '0;
      aborts   <= '0;
    end else begin
      if (write_hit && reg_addr == REG_CAPTURES) begin
        captures <= 32'(count_capture);
      end else begin
        captures <= captures + 32'(count_capture);
      end
      if (write_hit && reg_addr == REG_REUSES) begin
        reuses <= 32'(count_reuse);
      end else begin
        reuses <= reuses + 32'(count_reuse);
      end
      if (write_hit && reg_addr == REG_ABORTS) begin
        aborts <= 32'(cap_abort);
      end else begin
        aborts <= aborts + 32'(cap_abort);
      end
    end
  end

  // register access
  assign reg_pending = reg_req.valid && !reg_rsp.ready;
  assign reg_write = reg_req.write;
  assign reg_addr = {reg_req.addr[REG_ADDR_W-1:2], 2'b00};

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    write_ok  = 1'b0;
    unique case (reg_addr)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_CTRL: begin
        read_hit = 1'b0;
        write_ok = state == ST_IDLE;
      end
      REG_MAX_AGE: begin
        read_data = max_age;
        write_ok  = 1'b1;
      end
      REG_STATUS: begin
        read_data = {
          20'd0,
          desc.noncoh,
          2'd0,
          2'(desc.input_sel),
          1'b0,
          replay_busy,
          state != ST_IDLE,
          desc.valid
        };
      end
      REG_START_LO: read_data = desc.start[31:0];
      REG_START_HI: read_data = desc.start[63:32];
      REG_NCO: read_data = desc.nco_offset;
      REG_LENGTH: read_data = 32'(desc.length);
      REG_AGE: read_data = age;
      REG_PRN_LO: read_data = prn_map[31:0];
      REG_PRN_HI: read_data = prn_map[63:32];
      REG_CAPTURES: begin
        read_data = captures;
        write_ok  = 1'b1;
      end
      REG_REUSES: begin
        read_data = reuses;
        write_ok  = 1'b1;
      end
      REG_ABORTS: begin
        read_data = aborts;
        write_ok  = 1'b1;
      end
      default: read_hit = 1'b0;
    endcase
  end

  assign write_hit  = reg_pending && reg_write && write_ok;
  assign invalidate = write_hit && reg_addr == REG_CTRL && reg_req.wdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_age <= MAX_AGE_RESET;
    end else if (write_hit && reg_addr == REG_MAX_AGE) begin
      max_age <= reg_req.wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp.ready <= reg_pending;
      reg_rsp.error <= reg_pending && (reg_write ? !write_ok : !read_hit);
      reg_rsp.rdata <= (reg_pending && !reg_write && read_hit) ? read_data : '0;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_preload_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      preload_rd |-> !rd_en && !write_word && !capture_take)
  else $error("drn_snap: last-word read back meets another access");
  a_preload_before_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      preload_rd || (state == ST_CAPTURE && write_word && capture_word == last_word)
      |-> !capture_take)
  else $error("drn_snap: sample taken before the last-word read back");
  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |=> !reg_rsp.ready)
  else $error("drn_snap: response held");
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(replay_busy && (state == ST_ARM || state == ST_CAPTURE || state == ST_FINISH)))
  else $error("drn_snap: capture and replay overlap");
  a_no_write_during_replay :
  assert property (@(posedge clk) disable iff (!rst_n) write_word |-> !replay_busy)
  else $error("drn_snap: capture write during replay");
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cap_done |=> !cap_done)
  else $error("drn_snap: cap_done held");
  a_start_on_tick :
  assert property (@(posedge clk) disable iff (!rst_n) cap_ctl.start |-> tick.valid)
  else $error("drn_snap: capture start off the tick");
  a_capture_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_word |-> write_addr < WORD_ADDR_W'(WORDS))
  else $error("drn_snap: capture past the end of the RAM");
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req.valid && !reg_rsp.ready |=> reg_req.valid && $stable(
      reg_req
  ))
  else $error("drn_snap: register request dropped before its response");
  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |-> $past(reg_req.valid))
  else $error("drn_snap: response without a request");
  a_cap_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_req_valid && !cap_req_ready && !cap_abort |=> cap_req_valid && $stable(
      cap_req
  ))
  else $error("drn_snap: capture request dropped before acceptance");
  a_replay_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_req_valid && !replay_req_ready && !cap_abort
      |=> replay_req_valid && $stable(
      replay_req
  ))
  else $error("drn_snap: replay request dropped before acceptance");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
