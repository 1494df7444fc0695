module drn_fsync_ring
  import drn_pkg::*;
  import drn_fsync_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             cw_rd_valid,
    input  drn_cw_rd_req_t                   cw_rd,
    output logic                             cw_rsp_valid,
    output drn_cw_rd_rsp_t                   cw_rsp,
    output logic                             invalid_read,
    input  logic                             wr_valid,
    output logic                             wr_ready,
    input  logic           [  CHANNEL_W-1:0] wr_channel,
    input  logic           [     WORD_W-1:0] wr_word,
    input  ring_word_t                       wr_data,
    input  logic                             job_update,
    input  logic                             job_set,
    // verilator lint_off UNUSEDSIGNAL
    // high channel bits are zero on builds with fewer channels
    input  logic           [  CHANNEL_W-1:0] job_channel,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [FRAME_SEQ_W-1:0] job_seq
);

  localparam int unsigned NUM_CHANNELS = Cfg.num_channels;
  localparam int unsigned CHANNEL_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned BANK_DEPTH = NUM_CHANNELS << ROW_W;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned SUM_W = 12;
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(RING_WORDS - 1);

  // most recent job per channel
  logic [NUM_CHANNELS-1:0] job_live;
  logic [NUM_CHANNELS-1:0][FRAME_SEQ_W-1:0] job_live_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_live <= '0;
    end else if (job_update) begin
      job_live[CHANNEL_INDEX_W'(job_channel)] <= job_set;
    end
  end

  always_ff @(posedge clk) begin
    if (job_update && job_set) begin
      job_live_seq[CHANNEL_INDEX_W'(job_channel)] <= job_seq;
    end
  end

  // request register
  logic           req_valid;
  drn_cw_rd_req_t req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else begin
      req_valid <= cw_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cw_rd_valid) begin
      req <= cw_rd;
    end
  end

  // ring index of the first symbol of the request
  logic              in_range;
  logic [ SUM_W-1:0] sum;
  // verilator lint_off UNUSEDSIGNAL
  // start is below 1,000 and only the row part of next_word addresses a bank
  logic [ SUM_W-1:0] start;
  logic [WORD_W-1:0] next_word;
  // verilator lint_on UNUSEDSIGNAL
  logic [WORD_W-1:0] first_word;
  logic              first_odd;
  logic [ ROW_W-1:0] even_row;
  logic [ ROW_W-1:0] odd_row;
  logic              intact;

  assign in_range = req.channel < CHANNEL_W'(NUM_CHANNELS)
      && req.symbol < 8'(LDPC_N)
      && req.position < SYMBOL_INDEX_W'(FRAME_SYMBOLS);

  assign sum = SUM_W'(req.position) + SUM_W'(CODEWORD_OFFSET)
      + (SUM_W'(req.symbol) << 2) + (SUM_W'(req.symbol) << 1);

  always_comb begin
    if (!in_range) begin
      start = '0;
    end else if (sum >= SUM_W'(FRAME_SYMBOLS)) begin
      start = sum - SUM_W'(FRAME_SYMBOLS);
    end else begin
      start = sum;
    end
  end

  assign first_word = start[SYMBOL_INDEX_W-1:3];
  assign next_word = (first_word == LAST_WORD) ? '0 : first_word + 1'b1;

  // word 124 is kept in both banks, so it pairs with word 0 (odd copy) and word 123 (even copy)
  assign first_odd = (first_word == LAST_WORD) || first_word[0];
  assign even_row = first_odd ? next_word[WORD_W-1:1] : first_word[WORD_W-1:1];
  assign odd_row = first_odd ? first_word[WORD_W-1:1] : next_word[WORD_W-1:1];

  assign intact = in_range && job_live[CHANNEL_INDEX_W'(req.channel)] && job_live_seq[CHANNEL_INDEX_W'(req.channel)] == req.seq;

  // bank access stage
  logic                   access_valid;
  logic                   access_first_odd;
  logic [            2:0] access_offset;
  logic                   access_intact;
  logic                   access_read;
  logic                   access_last;
  logic [BANK_ADDR_W-1:0] access_even_addr;
  logic [BANK_ADDR_W-1:0] access_odd_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_valid <= 1'b0;
    end else begin
      access_valid <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      access_first_odd <= first_odd;
      access_offset <= start[2:0];
      access_intact <= intact;
      access_read <= in_range;
      access_last <= req.last;
      access_even_addr <= BANK_ADDR_W'({req.channel, even_row});
      access_odd_addr <= BANK_ADDR_W'({req.channel, odd_row});
    end
  end

  // writes take cycles with no read at the banks
  logic                         write_even;
  logic                         write_odd;
  logic                         even_en;
  logic                         odd_en;
  logic       [BANK_ADDR_W-1:0] even_addr;
  logic       [BANK_ADDR_W-1:0] odd_addr;
  logic       [BANK_ADDR_W-1:0] write_addr;
  ring_word_t                   even_rdata;
  ring_word_t                   odd_rdata;

  assign wr_ready = !access_valid;
  assign write_addr = BANK_ADDR_W'({wr_channel, wr_word[WORD_W-1:1]});
  assign write_even = wr_valid && wr_ready && (!wr_word[0] || wr_word == LAST_WORD);
  assign write_odd = wr_valid && wr_ready && (wr_word[0] || wr_word == LAST_WORD);
  // an out-of-range request is answered with intact low and leaves the banks alone
  assign even_en = (access_valid && access_read) || write_even;
  assign odd_en = (access_valid && access_read) || write_odd;
  assign even_addr = access_valid ? access_even_addr : write_addr;
  assign odd_addr = access_valid ? access_odd_addr : write_addr;

  drn_ram_sp #(
      .T    (ring_word_t),
      .DEPTH(BANK_DEPTH)
  ) u_even (
      .clk  (clk),
      .en   (even_en),
      .we   (write_even),
      .addr (even_addr),
      .wdata(wr_data),
      .rdata(even_rdata)
  );

  drn_ram_sp #(
      .T    (ring_word_t),
      .DEPTH(BANK_DEPTH)
  ) u_odd (
      .clk  (clk),
      .en   (odd_en),
      .we   (write_odd),
      .addr (odd_addr),
      .wdata(wr_data),
      .rdata(odd_rdata)
  );

  // select six symbols
  logic                                  data_valid;
  logic                                  data_first_odd;
  logic [               2:0]             data_offset;
  logic                                  data_intact;
  logic                                  data_last;
  logic [2*WORD_SYMBOLS-1:0][SOFT_W-1:0] pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
    end else begin
      data_valid <= access_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (access_valid) begin
      data_first_odd <= access_first_odd;
      data_offset <= access_offset;
      data_intact <= access_intact;
      data_last <= access_last;
    end
  end

  assign pair = data_first_odd ? {even_rdata, odd_rdata} : {odd_rdata, even_rdata};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_rsp_valid <= 1'b0;
      invalid_read <= 1'b0;
    end else begin
      cw_rsp_valid <= data_valid;
      invalid_read <= data_valid && data_last && !data_intact;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      for (int unsigned bit_index = 0; bit_index < GF_BITS; bit_index++) begin
        cw_rsp.llr[GF_BITS-1-bit_index] <= pair[4'(data_offset)+4'(bit_index)];
      end
      cw_rsp.intact <= data_intact;
    end
  end

`ifndef SYNTHESIS
  a_write_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_word
  ) && $stable(
      wr_channel
  ))
  else $error("drn_fsync_ring: write withdrawn while waiting");
  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> wr_word < WORD_W'(RING_WORDS) && wr_channel < CHANNEL_W'(NUM_CHANNELS))
  else $error("drn_fsync_ring: write out of range");
  a_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n) access_valid |-> !write_even && !write_odd)
  else $error("drn_fsync_ring: write met a read");
  a_response_order :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> ##3 cw_rsp_valid)
  else $error("drn_fsync_ring: response latency");
`endif

endmodule
