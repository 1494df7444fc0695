module drn_acq_pbuf
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    localparam int unsigned LANES = Cfg.num_lanes,
    localparam int unsigned WORD_GROUPS = LANES / LANES_PER_WORD,
    localparam int unsigned GROUP_W = $clog2(WORD_GROUPS)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     search_start,
    input  logic                                     flush,
    input  logic        [    DRIFT_W-1:0]            drift,
    input  logic                                     desc_valid,
    output logic                                     desc_ready,
    input  pass_desc_t                               desc,
    input  logic                                     wr_valid,
    input  logic        [PART_SLOT_W-1:0]            wr_slot,
    input  logic        [    GROUP_W-1:0]            wr_group,
    input  logic        [     WORD_W-1:0]            wr_data,
    input  logic                                     wr_window_end,
    output logic                                     block_valid,
    output block_info_t                              block_info,
    output logic                                     fft_valid,
    output logic        [      BIN_W-1:0]            fft_pos,
    output logic signed [            1:0][FFT_W-1:0] fft_a,
    output logic signed [            1:0][FFT_W-1:0] fft_b,
    output logic                                     idle
);

  localparam int unsigned DEPTH = PARTIAL_SLOTS * WORD_GROUPS;
  localparam int unsigned ADDR_W = PART_SLOT_W + GROUP_W;
  localparam int unsigned PROGRESS_W = 16;

  typedef struct packed {
    logic [PART_SLOT_W-1:0] slot;
    logic [GROUP_W-1:0] group;
    logic [WORD_W-1:0] data;
    logic window_end;
  } pbuf_write_t;

  logic [BIN_W-1:0] grid;

  // reader state
  logic have_pass;
  pass_desc_t pass;
  logic [3:0] window;
  logic [GROUP_W-1:0] group;
  logic [2:0] pair;
  logic parity;
  logic [DRIFT_BASE_W-1:0] drift_base;
  logic [PROGRESS_W-1:0] progress;
  logic [PROGRESS_W-1:0] group_pos;
  logic group_ready;
  logic start_block;

  // block being read
  logic block_active;
  logic block_parity;
  logic [GROUP_W-1:0] block_group;
  logic [2:0] block_pair;
  logic read_now;
  logic read_q;
  logic [2:0] read_pair_q;
  logic active_q;
  logic [BIN_W-1:0] grid_q;

  // partial RAM port
  logic ram_en;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_rdata;
  pbuf_write_t write_in;
  pbuf_write_t write_head;
  logic write_ready;
  logic write_pending;
  logic write_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid <= '0;
    end else begin
      grid <= grid + 1'b1;
    end
  end

  // one lane pair per 32-cycle block, each word group only after the writer has closed it
  assign group_ready = progress != group_pos;
  assign start_block = grid == 5'd31 && have_pass && group_ready && !flush;
  assign desc_ready  = !have_pass && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_pass <= 1'b0;
      pass <= '0;
      window <= '0;
      group <= '0;
      pair <= '0;
      parity <= 1'b0;
      drift_base <= '0;
      group_pos <= '0;
    end else if (search_start || flush) begin
      have_pass <= 1'b0;
      window <= '0;
      group <= '0;
      pair <= '0;
      drift_base <= '0;
      if (search_start) begin
        parity <= 1'b0;
        group_pos <= '0;
      end
    end else if (!have_pass) begin
      if (desc_valid) begin
        have_pass <= 1'b1;
        pass <= desc;
        window <= '0;
        group <= '0;
        pair <= '0;
        drift_base <= '0;
      end
    end else if (start_block) begin
      pair <= pair + 1'b1;
      if (pair == 3'd7) begin
        group_pos <= group_pos + 1'b1;
        group <= group + 1'b1;
        if (group == GROUP_W'(WORD_GROUPS - 1)) begin
          window <= window + 1'b1;
          parity <= !parity;
          drift_base <= drift_base + DRIFT_BASE_W'(drift);
          if (window == pass.noncoh - 1'b1) begin
            have_pass <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_active <= 1'b0;
      block_valid  <= 1'b0;
    end else begin
      block_valid <= start_block;
      if (start_block) begin
        block_active <= 1'b1;
      end else if (grid == 5'd31 || flush) begin
        block_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_block) begin
      block_parity <= parity;
      block_group <= group;
      block_pair <= pair;
      block_info <= '{
          kind: pass.kind,
          tau0: pass.tau0,
          first_window: window == '0,
          last_window: window == pass.noncoh - 1'b1,
          pass_end:
          window
          ==
          pass.noncoh
          - 1'b1 &&
          group
          ==
          GROUP_W
          '(
          WORD_GROUPS - 1
          ) &&
          pair
          == 3'd7,
          pair: PAIR_W'({group, pair}),
          drift_base: drift_base
      };
    end
  end

  // reads take grid cycles 0 to 19 of an active block, writes any other cycle
  assign read_now  = block_active && grid < 5'(WINDOW_PARTIALS);
  assign write_now = write_pending && !read_now;
  assign write_in  = '{slot: wr_slot, group: wr_group, data: wr_data, window_end: wr_window_end};

  drn_fifo #(
      .T    (pbuf_write_t),
      .DEPTH(2)
  ) u_write_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(wr_valid),
      .push_ready(write_ready),
      .push_data (write_in),
      .pop_valid (write_pending),
      .pop_ready (!read_now),
      .pop_data  (write_head),
      // verilator lint_off PINCONNECTEMPTY
      // the occupancy is not needed, push_ready covers it
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    ram_en = read_now || write_pending;
    ram_we = !read_now;
    if (read_now) begin
      ram_addr = {block_parity ? PART_SLOT_W'(grid + 5'd20) : PART_SLOT_W'(grid), block_group};
    end else begin
      ram_addr = {write_head.slot, write_head.group};
    end
  end

  drn_ram_sp #(
      .T    (logic [WORD_W-1:0]),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(write_head.data),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress <= '0;
    end else if (search_start) begin
      progress <= '0;
    end else if (write_now && write_head.window_end) begin
      progress <= progress + 1'b1;
    end
  end

  // two lanes of the word to the FFT inputs, zero padded past partial 19
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      active_q <= 1'b0;
      fft_valid <= 1'b0;
    end else begin
      read_q <= read_now;
      active_q <= block_active;
      fft_valid <= active_q;
    end
  end

  always_ff @(posedge clk) begin
    read_pair_q <= block_pair;
    grid_q <= grid;
    fft_pos <= grid_q;
    if (read_q) begin
      fft_a[0] <= FFT_W'(signed'(ram_rdata[32*read_pair_q+:PART_W]));
      fft_a[1] <= FFT_W'(signed'(ram_rdata[32*read_pair_q+PART_W+:PART_W]));
      fft_b[0] <= FFT_W'(signed'(ram_rdata[32*read_pair_q+16+:PART_W]));
      fft_b[1] <= FFT_W'(signed'(ram_rdata[32*read_pair_q+16+PART_W+:PART_W]));
    end else begin
      fft_a <= '0;
      fft_b <= '0;
    end
  end

  assign idle = !have_pass && !desc_valid && !block_active && !active_q && !fft_valid &&
      !write_pending;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_write_queue :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> write_ready)
  else $error("drn_acq_pbuf: partial write queue overflow");
  a_progress_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      PROGRESS_W'(progress - group_pos) <= PROGRESS_W'(2 * WORD_GROUPS))
  else $error("drn_acq_pbuf: writer more than two windows ahead of the reader");
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) start_block |-> progress != group_pos)
  else $error("drn_acq_pbuf: block started before its word group was written");
  a_noncoh :
  assert property (@(posedge clk) disable iff (!rst_n) have_pass |-> pass.noncoh != '0)
  else $error("drn_acq_pbuf: pass with zero windows");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
