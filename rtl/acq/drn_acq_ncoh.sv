module drn_acq_ncoh
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    localparam int unsigned LANES = Cfg.num_lanes,
    localparam int unsigned LANE_W = $clog2(LANES)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                search_start,
    input  logic        [       4:0]            power_shift,
    input  logic                                block_valid,
    input  block_info_t                         block_info,
    input  logic                                fft_valid,
    input  logic        [ BIN_W-1:0]            fft_pos,
    input  logic signed [       1:0][FFT_W-1:0] fft_a,
    input  logic signed [       1:0][FFT_W-1:0] fft_b,
    input  logic                                rd_valid,
    input  logic        [LANE_W-1:0]            rd_addr,
    input  logic        [ BIN_W-1:0]            rd_bin,
    output logic        [CELL_W-1:0]            rd_value,
    input  logic                                rate_load,
    input  logic        [      31:0]            rate_offset,
    input  logic        [ BIN_W-1:0]            rate_bin,
    output logic signed [RATE_W-1:0]            rate_value,
    output logic                                rate_busy,
    output logic                                cell_valid,
    output cell_t       [       1:0]            cells,
    output block_info_t                         cell_info,
    output logic                                cell_block_end,
    output logic                                busy
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_DEPTH = LANES / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned SQ_W = 2 * FFT_W;
  localparam int unsigned SUM_W = SQ_W + 1;
  localparam int unsigned BINS = 32;
  localparam int unsigned RATE_WORD_W = 24;
  localparam int unsigned FACTOR_W = 21;
  localparam int unsigned RATE_PROD_W = RATE_WORD_W + FACTOR_W;
  localparam logic signed [31:0] WORD_MAX = 32'sd8_388_607;
  localparam logic signed [31:0] WORD_MIN = -32'sd8_388_608;
  localparam logic [31:0] FIRST_OFFSET = 32'(BINS / 2) * BIN_WORD;
  localparam int unsigned SHIFT_PROD_W = RATE_W + DRIFT_BASE_W + 1;
  localparam int unsigned SHIFT_TOP_W = SHIFT_PROD_W - 34;
  localparam int unsigned ADDR_EXT_W = LANE_W + 2;
  localparam int unsigned STAGES = 8;

  typedef logic [CELL_W-1:0] cell_value_t;
  typedef logic [LANES_PER_WORD-1:0][CELL_W-1:0] word_t;

  typedef struct packed {
    logic block_valid;
    logic [BIN_W-1:0] pos;
    block_info_t info;
  } tag_t;

  typedef struct packed {
    logic valid;
    logic [LANE_W-1:0] addr;
    cell_value_t value;
  } lane_t;

  tag_t tag[STAGES];
  block_info_t info_now;
  block_info_t info_q;
  logic [BIN_W-1:0] bin_now;
  logic block_start;
  logic fifo_ready;
  logic fifo_valid;
  block_info_t fifo_head;

  // code rates of the bins
  logic [5:0] rate_left;
  logic [31:0] rate_freq;
  logic [BIN_W-1:0] rate_freq_bin;
  logic rate_word_valid;
  logic [BIN_W-1:0] rate_word_bin;
  logic signed [RATE_WORD_W-1:0] rate_word;
  logic [1:0] rate_prod_valid;
  logic [1:0][BIN_W-1:0] rate_prod_bin;
  logic [RATE_PROD_W-1:0] rate_prod;
  logic signed [BINS-1:0][RATE_W-1:0] rates;

  // power and drift products
  logic [1:0][1:0][SQ_W-1:0] square;
  logic signed [RATE_W-1:0] rate_q;
  logic [DRIFT_BASE_W-1:0] drift_base_q;
  logic [SHIFT_PROD_W-1:0] shift_prod;
  logic [1:0][SUM_W-1:0] power_sum;
  logic [1:0][SUM_W-1:0] power_rounded;
  logic signed [ADDR_EXT_W-1:0] addr_ext[2];
  lane_t lane5[2];
  lane_t lane6[2];
  lane_t lane7[2];
  lane_t lane8[2];
  word_t old_word[2];
  word_t new_word[2];
  word_t write_word[2];
  cell_value_t cell_value[2];

  // banks indexed by address parity and bin bit 4
  logic [BANKS-1:0] bank_en;
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_addr;
  word_t bank_wdata[BANKS];
  word_t bank_rdata[BANKS];
  logic [BANKS-1:0][2:0] bank_users;
  logic rd_q;
  logic [1:0] rd_bank_q;
  logic [3:0] rd_slot_q;

  assign block_start = fft_valid && fft_pos == '0;
  assign info_now = block_start ? fifo_head : info_q;
  assign bin_now = bit_reverse(fft_pos);

  drn_fifo #(
      .T    (block_info_t),
      .DEPTH(4)
  ) u_blocks (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (search_start),
      .push_valid(block_valid),
      .push_ready(fifo_ready),
      .push_data (block_info),
      .pop_valid (fifo_valid),
      .pop_ready (block_start),
      .pop_data  (fifo_head),
      // verilator lint_off PINCONNECTEMPTY
      // the occupancy is not needed, push_ready covers it
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk) begin
    if (block_start) begin
      info_q <= fifo_head;
    end
  end

  // stage tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < STAGES; s++) begin
        tag[s] <= '0;
      end
    end else begin
      tag[0] <= '{block_valid: fft_valid, pos: fft_pos, info: info_now};
      for (int unsigned s = 1; s < STAGES; s++) begin
        tag[s] <= tag[s-1];
      end
    end
  end

  // squared magnitudes
  for (genvar f = 0; f < 2; f++) begin : g_power
    for (genvar c = 0; c < 2; c++) begin : g_part
      drn_mult #(
          .A_W(FFT_W),
          .B_W(FFT_W)
      ) u_square (
          .clk(clk),
          .a  (f == 0 ? fft_a[c] : fft_b[c]),
          .b  (f == 0 ? fft_a[c] : fft_b[c]),
          .p  (square[f][c])
      );
    end
  end

  // bins -16 to +15, one frequency per cycle after each capture request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_left <= '0;
      rate_freq <= '0;
      rate_freq_bin <= '0;
    end else if (rate_load) begin
      rate_left <= 6'(BINS);
      rate_freq <= rate_offset - FIRST_OFFSET;
      rate_freq_bin <= BIN_W'(BINS / 2);
    end else if (rate_left != '0) begin
      rate_left <= rate_left - 1'b1;
      rate_freq <= rate_freq + BIN_WORD;
      rate_freq_bin <= rate_freq_bin + 1'b1;
    end
  end

  // clamped to 24 bits as in the propagation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_word_valid <= 1'b0;
      rate_word_bin <= '0;
      rate_word <= '0;
      rate_prod_valid <= '0;
      rate_prod_bin <= '0;
    end else begin
      rate_word_valid <= rate_left != '0;
      rate_word_bin   <= rate_freq_bin;
      if ($signed(rate_freq) > WORD_MAX) begin
        rate_word <= WORD_MAX[RATE_WORD_W-1:0];
      end else if ($signed(rate_freq) < WORD_MIN) begin
        rate_word <= WORD_MIN[RATE_WORD_W-1:0];
      end else begin
        rate_word <= rate_freq[RATE_WORD_W-1:0];
      end
      rate_prod_valid <= {rate_prod_valid[0], rate_word_valid};
      rate_prod_bin   <= {rate_prod_bin[0], rate_word_bin};
    end
  end

  drn_mult #(
      .A_W(RATE_WORD_W),
      .B_W(FACTOR_W)
  ) u_rate (
      .clk(clk),
      .a  (rate_word),
      .b  (FACTOR_W'(RATE_FACTOR)),
      .p  (rate_prod)
  );

  always_ff @(posedge clk) begin
    if (rate_prod_valid[1]) begin
      rates[rate_prod_bin[1]] <= RATE_W'($signed(rate_prod) >>> 20);
    end
    rate_value <= rates[rate_bin];
  end

  assign rate_busy = rate_load || rate_left != '0 || rate_word_valid || rate_prod_valid != '0;

  // s(b, w) = R_b x D_w, with the rate read a cycle ahead of the product
  always_ff @(posedge clk) begin
    rate_q <= rates[bin_now];
    drift_base_q <= info_now.drift_base;
  end

  drn_mult #(
      .A_W(RATE_W),
      .B_W(DRIFT_BASE_W + 1)
  ) u_shift (
      .clk(clk),
      .a  (rate_q),
      .b  ({1'b0, drift_base_q}),
      .p  (shift_prod)
  );

  // (p + 2^35) >> 36 needs only the bits from 35 up
  function automatic logic signed [2:0] clamp_shift(logic [SHIFT_PROD_W-1:0] product);
    logic signed [SHIFT_TOP_W-1:0] rounded;
    logic signed [2:0] result;
    rounded = ($signed({product[SHIFT_PROD_W-1], product[SHIFT_PROD_W-1:35]}) + SHIFT_TOP_W'(1)) >>>
        1;
    if (rounded > SHIFT_TOP_W'(2)) begin
      result = 3'sd2;
    end else if (rounded < -SHIFT_TOP_W'(2)) begin
      result = -3'sd2;
    end else begin
      result = 3'(rounded);
    end
    return result;
  endfunction

  function automatic cell_value_t scale_power(logic [SUM_W-1:0] value, logic [4:0] shift);
    logic [SUM_W-1:0] shifted;
    shifted = value >> shift;
    return (shifted > SUM_W'(CELL_MAX)) ? CELL_MAX : cell_value_t'(shifted);
  endfunction

  // stage 2 sums
  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < 2; f++) begin
      power_sum[f] <= SUM_W'(square[f][0]) + SUM_W'(square[f][1]);
    end
  end

  // stage 3 rounding and addresses
  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < 2; f++) begin
      power_rounded[f] <= power_sum[f] +
          ((power_shift == '0) ? '0 : SUM_W'(1) << (power_shift - 1'b1));
      addr_ext[f] <= ADDR_EXT_W'({tag[2].info.pair, 1'b0}) + ADDR_EXT_W'(f) +
          ADDR_EXT_W'(clamp_shift(
          shift_prod
      ));
    end
  end

  // stage 4 cell values, dropped outside the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane5[0] <= '0;
      lane5[1] <= '0;
    end else begin
      for (int unsigned f = 0; f < 2; f++) begin
        lane5[f] <= '{
            valid: tag[3].block_valid && addr_ext[f] >= 0 && addr_ext[f] < ADDR_EXT_W'(LANES),
            addr: LANE_W'(addr_ext[f]),
            value: scale_power(power_rounded[f], power_shift)
        };
      end
    end
  end

  // read in stage 5, old word in stage 6, new word in stage 7, write-back in stage 8
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < 2; f++) begin
        lane6[f] <= '0;
        lane7[f] <= '0;
        lane8[f] <= '0;
      end
    end else begin
      lane6 <= lane5;
      lane7 <= lane6;
      lane8 <= lane7;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // each helper takes the whole address and bin and uses its own bits of them
  function automatic logic [1:0] bank_of(logic [LANE_W-1:0] addr, logic [BIN_W-1:0] bin);
    return {addr[0], bin[BIN_W-1]};
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] word_of(logic [LANE_W-1:0] addr,
                                                     logic [BIN_W-1:0] bin);
    return BANK_ADDR_W'({bin[BIN_W-2:0], addr[LANE_W-1:5]});
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < 2; f++) begin
      old_word[f] <= bank_rdata[bank_of(lane6[f].addr, bit_reverse(tag[5].pos))];
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < 2; f++) begin
      logic [3:0] slot;
      logic [CELL_W:0] sum;
      slot = lane7[f].addr[4:1];
      new_word[f] = old_word[f];
      sum = (CELL_W + 1)'(old_word[f][slot]) + (CELL_W + 1)'(lane7[f].value);
      if (tag[6].info.first_window) begin
        new_word[f][slot] = lane7[f].value;
      end else begin
        new_word[f][slot] = sum[CELL_W] ? CELL_MAX : sum[CELL_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < 2; f++) begin
      write_word[f] <= new_word[f];
      cell_value[f] <= new_word[f][lane7[f].addr[4:1]];
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < 2; f++) begin
      cells[f] = '{
          valid: lane8[f].valid,
          value: cell_value[f],
          addr: (PAIR_W + 1)'(lane8[f].addr),
          bin: bit_reverse(tag[7].pos)
      };
    end
  end

  assign cell_valid = tag[7].block_valid;
  assign cell_info = tag[7].info;
  assign cell_block_end = tag[7].block_valid && tag[7].pos == 5'd31;

  // bank ports
  always_comb begin
    logic [BIN_W-1:0] read_bin;
    logic [BIN_W-1:0] write_bin;
    read_bin = bit_reverse(tag[4].pos);
    write_bin = bit_reverse(tag[7].pos);
    bank_en = '0;
    bank_we = '0;
    bank_users = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_addr[b]  = '0;
      bank_wdata[b] = write_word[0];
    end
    for (int unsigned f = 0; f < 2; f++) begin
      if (lane5[f].valid) begin
        bank_en[bank_of(lane5[f].addr, read_bin)] = 1'b1;
        bank_addr[bank_of(lane5[f].addr, read_bin)] = word_of(lane5[f].addr, read_bin);
        bank_users[bank_of(lane5[f].addr, read_bin)][f] = 1'b1;
      end
    end
    for (int unsigned f = 0; f < 2; f++) begin
      if (lane8[f].valid) begin
        bank_en[bank_of(lane8[f].addr, write_bin)] = 1'b1;
        bank_we[bank_of(lane8[f].addr, write_bin)] = 1'b1;
        bank_addr[bank_of(lane8[f].addr, write_bin)] = word_of(lane8[f].addr, write_bin);
        bank_wdata[bank_of(lane8[f].addr, write_bin)] = write_word[f];
        bank_users[bank_of(lane8[f].addr, write_bin)][f] = 1'b1;
      end
    end
    if (rd_valid) begin
      bank_en[bank_of(rd_addr, rd_bin)] = 1'b1;
      bank_addr[bank_of(rd_addr, rd_bin)] = word_of(rd_addr, rd_bin);
      bank_users[bank_of(rd_addr, rd_bin)][2] = 1'b1;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    drn_ram_sp #(
        .T    (word_t),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // controller read-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q <= 1'b0;
    end else begin
      rd_q <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rd_bank_q <= bank_of(rd_addr, rd_bin);
      rd_slot_q <= rd_addr[4:1];
    end
    if (rd_q) begin
      rd_value <= bank_rdata[rd_bank_q][rd_slot_q];
    end
  end

  always_comb begin
    busy = fft_valid || fifo_valid;
    for (int unsigned s = 0; s < STAGES; s++) begin
      busy = busy || tag[s].block_valid;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_block_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid |-> fifo_ready)
  else $error("drn_acq_ncoh: block queue overflow");
  a_block_info :
  assert property (@(posedge clk) disable iff (!rst_n) block_start |-> fifo_valid)
  else $error("drn_acq_ncoh: FFT block without its block record");
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_users[b]))
    else $error("drn_acq_ncoh: bank %0d conflict", b);
  end
  a_lanes_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane5[0].valid && lane5[1].valid |-> lane5[0].addr[0] != lane5[1].addr[0])
  else $error("drn_acq_ncoh: FFT lanes in one address parity");
  a_readback_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !busy)
  else $error("drn_acq_ncoh: read-back while the pipeline runs");
  a_rate_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rate_load |-> !busy && !rd_valid)
  else $error("drn_acq_ncoh: bin rates reloaded while a pass or a read-back uses them");
  a_rates_settled :
  assert property (@(posedge clk) disable iff (!rst_n) (fft_valid || rd_valid) |-> !rate_busy)
  else $error("drn_acq_ncoh: transform output or read-back while the bin rates are computed");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
