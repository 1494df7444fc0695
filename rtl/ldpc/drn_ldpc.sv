module drn_ldpc
  import drn_pkg::*;
  import drn_ldpc_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic           [Cfg.num_channels-1:0][GEN_W-1:0] chan_gen,
    input  logic                                             job_valid,
    output logic                                             job_ready,
    input  drn_job_t                                         job,
    output logic                                             cw_rd_valid,
    output drn_cw_rd_req_t                                   cw_rd,
    input  logic                                             cw_rsp_valid,
    input  drn_cw_rd_rsp_t                                   cw_rsp,
    output logic                                             frame_valid,
    input  logic                                             frame_ready,
    output drn_frame_t                                       frame,
    input  drn_reg_req_t                                     reg_req,
    output drn_reg_rsp_t                                     reg_rsp,
    output logic                                             evt_drop
);

  localparam int unsigned CHANNELS = Cfg.num_channels;
  localparam int unsigned QUEUE_COUNT_W = $clog2(CHANNELS + 1);
  localparam int unsigned READ_W = $clog2(LDPC_N + 1);

  // register map
  localparam logic [REG_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [REG_ADDR_W-1:0] ADDR_CONFIG = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam logic [REG_ADDR_W-1:0] ADDR_COMMAND = 12'h014;
  localparam logic [REG_ADDR_W-1:0] ADDR_JOBS = 12'h020;
  localparam logic [REG_ADDR_W-1:0] ADDR_DECODED = 12'h024;
  localparam logic [REG_ADDR_W-1:0] ADDR_CONVERGED = 12'h028;
  localparam logic [REG_ADDR_W-1:0] ADDR_DROP_FULL = 12'h02C;
  localparam logic [REG_ADDR_W-1:0] ADDR_DROP_STALE = 12'h030;
  localparam logic [REG_ADDR_W-1:0] ADDR_DROP_INVALID = 12'h034;
  localparam logic [REG_ADDR_W-1:0] ADDR_DROP_FLUSH = 12'h038;
  localparam logic [REG_ADDR_W-1:0] ADDR_LAST_CYCLES = 12'h03C;
  localparam logic [REG_ADDR_W-1:0] ADDR_LAST_RESULT = 12'h040;
  localparam logic [REG_ADDR_W-1:0] ADDR_TABLE = 12'h400;
  localparam logic [REG_ADDR_W-1:0] ADDR_TABLE_END = ADDR_TABLE + REG_ADDR_W'(4 * EDGES);
  localparam logic [31:0] ID_VALUE = 32'hD7A0_0000 | 32'(REGION_LDPC);
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [ITER_W-1:0] LIMIT_RESET = ITER_W'(LDPC_MAX_ITER);
  localparam logic [OFFSET_W-1:0] OFFSET_RESET = OFFSET_W'(3);

  typedef enum logic [2:0] {
    S_IDLE,
    S_FETCH,
    S_READ,
    S_LOAD,
    S_DECODE,
    S_OUTPUT,
    S_DRAIN
  } state_e;

  state_e state;

  // control and configuration
  logic enable;
  logic flush;
  logic clear;
  logic [ITER_W-1:0] limit;
  logic [OFFSET_W-1:0] offset;
  logic build_pending;
  logic table_ready;
  logic build_start;
  logic building;
  logic build_done;
  logic build_error;
  logic busy;
  logic table_open;

  assign busy = state != S_IDLE;
  assign table_open = !enable && !busy && !building;

  // job queue
  logic queue_push;
  logic queue_full;
  logic queue_pop;
  logic queue_pop_valid;
  drn_job_t queue_job;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  logic job_take;

  // ready from the first cycle after reset on, then never low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_ready <= 1'b0;
    end else begin
      job_ready <= 1'b1;
    end
  end

  assign job_take   = job_valid && job_ready;
  assign queue_push = job_take && !flush;

  drn_ldpc_queue #(
      .T    (drn_job_t),
      .DEPTH(CHANNELS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (queue_push),
      .push_data(job),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_valid(queue_pop_valid),
      .pop_data (queue_job),
      .count    (queue_count)
  );

  // parity-check table
  logic table_we;
  logic table_re;
  logic [EDGE_W-1:0] table_addr;
  table_entry_t table_wdata;
  logic [COL_W-1:0] table_column;
  gf_t table_coef;
  logic edge_re;
  logic [EDGE_W-1:0] edge_addr;
  table_entry_t edge_entry;
  logic edge_second;
  logic [VAR_W-1:0] first_column;
  logic [ROW_W-1:0] first_row;
  gf_t first_coef;

  drn_ldpc_table u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .host_we     (table_we),
      .host_addr   (table_addr),
      .host_wdata  (table_wdata),
      .host_re     (table_re),
      .host_column (table_column),
      .host_coef   (table_coef),
      .build_start (build_start),
      .building    (building),
      .build_done  (build_done),
      .build_error (build_error),
      .edge_re     (edge_re),
      .edge_addr   (edge_addr),
      .edge_entry  (edge_entry),
      .edge_second (edge_second),
      .first_column(first_column),
      .first_row   (first_row),
      .first_coef  (first_coef)
  );

  // decoder core
  drn_job_t current;
  logic load_start;
  logic core_rsp_valid;
  logic load_done;
  logic decode_start;
  logic decode_done;
  logic converged;
  logic [ITER_W-1:0] iterations;
  gf_t [LDPC_K-1:0] decisions;

  drn_ldpc_core u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .load_start  (load_start),
      .polarity    (current.polarity),
      .rsp_valid   (core_rsp_valid),
      .rsp_llr     (cw_rsp.llr),
      .load_done   (load_done),
      .decode_start(decode_start),
      .limit       (limit),
      .offset      (offset),
      .decode_done (decode_done),
      .converged   (converged),
      .iterations  (iterations),
      .decisions   (decisions),
      .edge_re     (edge_re),
      .edge_addr   (edge_addr),
      .edge_entry  (edge_entry),
      .edge_second (edge_second),
      .first_column(first_column),
      .first_row   (first_row),
      .first_coef  (first_coef)
  );

  // generation checks
  logic fetch_stale;
  logic output_stale;

  function automatic logic is_stale(logic [CHANNEL_W-1:0] channel, logic [GEN_W-1:0] gen,
                                    logic [CHANNELS-1:0][GEN_W-1:0] generations);
    logic stale;
    if (channel >= CHANNEL_W'(CHANNELS)) begin
      stale = 1'b1;
    end else begin
      stale = gen != generations[channel];
    end
    return stale;
  endfunction

  assign fetch_stale  = is_stale(queue_job.channel, queue_job.gen, chan_gen);
  assign output_stale = is_stale(current.channel, current.gen, chan_gen);

  // job sequencing
  logic [READ_W-1:0] read_index;
  logic [READ_W-1:0] outstanding;
  logic [READ_W-1:0] outstanding_next;
  logic intact;
  logic frame_free;
  logic [31:0] job_cycles;
  logic drop_full;
  logic drop_stale;
  logic drop_invalid;
  logic output_done;
  logic [QUEUE_COUNT_W+1:0] drop_flushed;

  assign frame_free = !frame_valid || frame_ready;
  assign queue_pop = state == S_IDLE && enable && table_ready && queue_count != '0 && !flush;
  assign cw_rd_valid = state == S_READ && !flush;
  assign cw_rd.channel = current.channel;
  assign cw_rd.seq = current.seq;
  assign cw_rd.position = current.position;
  assign cw_rd.symbol = 8'(read_index);
  assign cw_rd.last = read_index == READ_W'(LDPC_N - 1);
  assign core_rsp_valid = cw_rsp_valid && (state == S_READ || state == S_LOAD);
  assign load_start = state == S_FETCH && queue_pop_valid && !fetch_stale && !flush;
  assign decode_start = state == S_LOAD && load_done && intact && outstanding == '0 && !flush;
  assign output_done = state == S_OUTPUT && frame_free && !flush;
  assign drop_full = job_take && !flush && queue_full;
  assign drop_stale = (state == S_FETCH && queue_pop_valid && fetch_stale && !flush) ||
      (output_done && output_stale);
  assign drop_invalid = state == S_LOAD && load_done && !intact && outstanding == '0 && !flush;
  assign outstanding_next = outstanding + READ_W'(cw_rd_valid) - READ_W'(cw_rsp_valid);
  assign drop_flushed = flush ? ((QUEUE_COUNT_W + 2)'(queue_count) +
                                 (QUEUE_COUNT_W + 2)'(busy && state != S_DRAIN) +
                                 (QUEUE_COUNT_W + 2)'(job_take)) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= S_IDLE;
      current     <= '0;
      read_index  <= '0;
      outstanding <= '0;
      intact      <= 1'b0;
      job_cycles  <= '0;
    end else begin
      outstanding <= outstanding_next;
      if (core_rsp_valid && !cw_rsp.intact) begin
        intact <= 1'b0;
      end
      job_cycles <= job_cycles + 1'b1;

      if (flush) begin
        state <= (outstanding_next != '0) ? S_DRAIN : S_IDLE;
      end else begin
        unique case (state)
          S_IDLE: begin
            if (queue_pop) begin
              state <= S_FETCH;
            end
          end
          S_FETCH: begin
            if (queue_pop_valid) begin
              current <= queue_job;
              read_index <= '0;
              intact <= 1'b1;
              job_cycles <= '0;
              state <= fetch_stale ? S_IDLE : S_READ;
            end
          end
          S_READ: begin
            read_index <= read_index + 1'b1;
            if (cw_rd.last) begin
              state <= S_LOAD;
            end
          end
          S_LOAD: begin
            if (decode_start) begin
              state <= S_DECODE;
            end else if (drop_invalid) begin
              state <= S_IDLE;
            end
          end
          S_DECODE: begin
            if (decode_done) begin
              state <= S_OUTPUT;
            end
          end
          S_OUTPUT: begin
            if (output_done) begin
              state <= S_IDLE;
            end
          end
          S_DRAIN: begin
            if (outstanding_next == '0) begin
              state <= S_IDLE;
            end
          end
          default: state <= S_IDLE;
        endcase
      end
    end
  end

  // output frame
  function automatic logic [MESSAGE_BITS-1:0] message_of(gf_t [LDPC_K-1:0] symbols);
    logic [MESSAGE_BITS-1:0] bits;
    for (int unsigned m = 0; m < LDPC_K; m++) begin
      bits[MESSAGE_BITS-1-GF_BITS*m-:GF_BITS] = symbols[m];
    end
    return bits;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid <= 1'b0;
    end else if (output_done && !output_stale) begin
      frame_valid <= 1'b1;
    end else if (frame_ready) begin
      frame_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (output_done && !output_stale) begin
      frame.channel <= current.channel;
      frame.gen <= current.gen;
      frame.seq <= current.seq;
      frame.polarity <= current.polarity;
      frame.status <= current.status;
      frame.rx_count <= current.rx_count;
      frame.iterations <= iterations;
      frame.converged <= converged;
      frame.bits <= message_of(decisions);
    end
  end

  // counters
  logic [31:0] count_jobs;
  logic [31:0] count_decoded;
  logic [31:0] count_converged;
  logic [31:0] count_drop_full;
  logic [31:0] count_drop_stale;
  logic [31:0] count_drop_invalid;
  logic [31:0] count_drop_flush;
  logic [31:0] last_cycles;
  logic [ITER_W-1:0] last_iterations;
  logic last_converged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_jobs         <= '0;
      count_decoded      <= '0;
      count_converged    <= '0;
      count_drop_full    <= '0;
      count_drop_stale   <= '0;
      count_drop_invalid <= '0;
      count_drop_flush   <= '0;
      last_cycles        <= '0;
      last_iterations    <= '0;
      last_converged     <= 1'b0;
      evt_drop           <= 1'b0;
    end else begin
      evt_drop <= drop_full || drop_stale || drop_invalid || drop_flushed != '0;
      if (clear) begin
        count_jobs         <= '0;
        count_decoded      <= '0;
        count_converged    <= '0;
        count_drop_full    <= '0;
        count_drop_stale   <= '0;
        count_drop_invalid <= '0;
        count_drop_flush   <= '0;
        last_cycles        <= '0;
        last_iterations    <= '0;
        last_converged     <= 1'b0;
      end else begin
        count_jobs <= count_jobs + 32'(job_take);
        count_drop_full <= count_drop_full + 32'(drop_full);
        count_drop_stale <= count_drop_stale + 32'(drop_stale);
        count_drop_invalid <= count_drop_invalid + 32'(drop_invalid);
        count_drop_flush <= count_drop_flush + 32'(drop_flushed);
        if (output_done) begin
          last_cycles <= job_cycles + 1'b1;
          last_iterations <= iterations;
          last_converged <= converged;
          if (!output_stale) begin
            count_decoded   <= count_decoded + 1'b1;
            count_converged <= count_converged + 32'(converged);
          end
        end
      end
    end
  end

  // register access
  logic accept;
  logic table_read_wait;
  logic rsp_cooldown;
  logic [REG_ADDR_W-1:0] addr;
  logic in_table;
  logic [EDGE_W-1:0] table_index;
  logic rsp_error;
  logic [31:0] rsp_rdata;
  logic [31:0] status_word;

  assign addr = reg_req.addr;
  assign accept = reg_req.valid && !table_read_wait && !reg_rsp.ready && !rsp_cooldown;
  assign in_table = addr >= ADDR_TABLE && addr < ADDR_TABLE_END && addr[1:0] == 2'b00;
  assign table_index = EDGE_W'((addr - ADDR_TABLE) >> 2);
  assign table_addr = table_index;
  assign table_wdata.column = reg_req.wdata[COL_W-1:0];
  assign table_wdata.coef = reg_req.wdata[8+:GF_BITS];
  assign table_wdata.inverse = gf_inv(reg_req.wdata[8+:GF_BITS]);
  assign table_we = accept && reg_req.write && in_table && table_open &&
      reg_req.wdata[COL_W-1:0] < COL_W'(LDPC_N) && reg_req.wdata[8+:GF_BITS] != '0;
  assign table_re = accept && !reg_req.write && in_table && table_open;

  assign status_word = {
    8'd0, 8'(queue_count), 11'd0, frame_valid, building, build_error, table_ready, busy
  };

  always_comb begin
    rsp_error = 1'b0;
    rsp_rdata = '0;
    if (in_table) begin
      rsp_error = !table_open || (reg_req.write && !table_we);
    end else begin
      unique case (addr)
        ADDR_ID: begin
          rsp_rdata = ID_VALUE;
          rsp_error = reg_req.write;
        end
        ADDR_VERSION: begin
          rsp_rdata = VERSION_VALUE;
          rsp_error = reg_req.write;
        end
        ADDR_CTRL: rsp_rdata = {31'd0, enable};
        ADDR_COMMAND: rsp_rdata = '0;
        ADDR_CONFIG: begin
          rsp_rdata = {20'd0, OFFSET_W'(offset), 2'd0, limit};
          rsp_error = reg_req.write && (reg_req.wdata[ITER_W-1:0] == '0 ||
                                        reg_req.wdata[ITER_W-1:0] > ITER_W'(LDPC_MAX_ITER));
        end
        ADDR_STATUS: begin
          rsp_rdata = status_word;
          rsp_error = reg_req.write;
        end
        ADDR_JOBS: begin
          rsp_rdata = count_jobs;
          rsp_error = reg_req.write;
        end
        ADDR_DECODED: begin
          rsp_rdata = count_decoded;
          rsp_error = reg_req.write;
        end
        ADDR_CONVERGED: begin
          rsp_rdata = count_converged;
          rsp_error = reg_req.write;
        end
        ADDR_DROP_FULL: begin
          rsp_rdata = count_drop_full;
          rsp_error = reg_req.write;
        end
        ADDR_DROP_STALE: begin
          rsp_rdata = count_drop_stale;
          rsp_error = reg_req.write;
        end
        ADDR_DROP_INVALID: begin
          rsp_rdata = count_drop_invalid;
          rsp_error = reg_req.write;
        end
        ADDR_DROP_FLUSH: begin
          rsp_rdata = count_drop_flush;
          rsp_error = reg_req.write;
        end
        ADDR_LAST_CYCLES: begin
          rsp_rdata = last_cycles;
          rsp_error = reg_req.write;
        end
        ADDR_LAST_RESULT: begin
          rsp_rdata = {23'd0, last_converged, 2'd0, last_iterations};
          rsp_error = reg_req.write;
        end
        default: rsp_error = 1'b1;
      endcase
    end
  end

  assign flush = accept && reg_req.write && addr == ADDR_COMMAND && reg_req.wdata[0];
  assign clear = accept && reg_req.write && addr == ADDR_COMMAND && reg_req.wdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp         <= '0;
      table_read_wait <= 1'b0;
      rsp_cooldown    <= 1'b0;
      enable          <= 1'b0;
      limit           <= LIMIT_RESET;
      offset          <= OFFSET_RESET;
    end else begin
      reg_rsp.ready <= 1'b0;
      rsp_cooldown  <= reg_rsp.ready;
      if (table_read_wait) begin
        table_read_wait <= 1'b0;
        reg_rsp.ready   <= 1'b1;
        reg_rsp.error   <= 1'b0;
        reg_rsp.rdata   <= {18'd0, table_coef, table_column};
      end else if (accept) begin
        if (table_re) begin
          table_read_wait <= 1'b1;
        end else begin
          reg_rsp.ready <= 1'b1;
          reg_rsp.error <= rsp_error;
          reg_rsp.rdata <= reg_req.write ? '0 : rsp_rdata;
        end
        if (reg_req.write && !rsp_error) begin
          if (addr == ADDR_CTRL) begin
            enable <= reg_req.wdata[0];
          end
          if (addr == ADDR_CONFIG) begin
            limit  <= reg_req.wdata[ITER_W-1:0];
            offset <= reg_req.wdata[8+:OFFSET_W];
          end
        end
      end
    end
  end

  // table build on every enable
  assign build_start = build_pending && !busy && !building;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_pending <= 1'b0;
      table_ready   <= 1'b0;
    end else begin
      if (build_done) begin
        table_ready <= enable && !build_error && !build_pending;
      end
      if (accept && reg_req.write && addr == ADDR_CTRL) begin
        build_pending <= reg_req.wdata[0] && (!enable || build_pending);
        if (!reg_req.wdata[0]) begin
          table_ready <= 1'b0;
        end
      end else if (build_start) begin
        build_pending <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cw_rd_valid |-> 32'(cw_rd.channel) < Cfg.num_channels
      && 32'(cw_rd.position) < FRAME_SYMBOLS && 32'(cw_rd.symbol) < LDPC_N)
  else $error("drn_ldpc: codeword read out of range");
  a_frame_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid && !frame_ready |=> frame_valid && $stable(
      frame
  ))
  else $error("drn_ldpc: frame changed while stalled");
  a_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |-> reg_req.valid)
  else $error("drn_ldpc: register answer without a request");
  a_reads_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) cw_rsp_valid |-> outstanding != '0)
  else $error("drn_ldpc: codeword response without a request");
  a_table_closed :
  assert property (@(posedge clk) disable iff (!rst_n) table_we |-> !enable && !busy)
  else $error("drn_ldpc: table written while in use");
  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> table_ready && enable)
  else $error("drn_ldpc: job started without a table");
  a_ready_after_check :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(table_ready) |-> !building)
  else $error("drn_ldpc: table ready while a check runs");
`endif

endmodule
