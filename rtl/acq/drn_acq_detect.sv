module drn_acq_detect
  import drn_pkg::*;
  import drn_acq_pkg::*;
#(
    parameter drn_cfg_t Cfg = DRN_CFG_LARGE,
    localparam int unsigned LANES = Cfg.num_lanes,
    localparam int unsigned LANE_W = $clog2(LANES)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              cell_valid,
    input  cell_t       [1:0] cells,
    // verilator lint_off UNUSEDSIGNAL
    // detection needs only the window and pass fields of the block record
    input  block_info_t       cell_info,
    // verilator lint_on UNUSEDSIGNAL
    input  logic              cell_block_end,
    output logic              result_valid,
    output det_result_t       result
);

  localparam int unsigned LIST = 4;
  localparam int unsigned DRAIN = LIST + 2;
  localparam int unsigned FLOOR_W = CELL_W + LANE_W + BIN_W;
  localparam int unsigned FLOOR_LOW_W = 32;
  localparam int unsigned FLOOR_HIGH_W = FLOOR_W - FLOOR_LOW_W;
  localparam int unsigned ADDR_W = PAIR_W + 1;
  localparam logic [ADDR_W-1:0] INNER_LOW = ADDR_W'(EDGE_MARGIN);
  localparam logic [ADDR_W-1:0] INNER_HIGH = ADDR_W'(LANES - 1 - EDGE_MARGIN);
  localparam logic [ADDR_W-1:0] BOX_LOW = ADDR_W'(LANES / 2 - 2);
  localparam logic [ADDR_W-1:0] BOX_HIGH = ADDR_W'(LANES / 2 + 2);

  logic collect;
  logic box_mode;
  cell_t [1:0] inner;
  cell_t [1:0] in_box;
  cell_t candidate;
  cell_t box_candidate;
  cell_t box_best;
  cell_t entry[LIST];
  cell_t carry[LIST];
  cell_t incoming[LIST];
  logic [CELL_W:0] pair_sum;
  logic pair_sum_valid;
  logic [FLOOR_LOW_W-1:0] floor_low;
  logic [FLOOR_HIGH_W-1:0] floor_high;
  logic floor_carry;
  logic [DRAIN-1:0] drain;
  logic finish;
  cell_t reference;
  logic [LIST-1:0] apart;
  logic [CELL_W-1:0] second;
  pass_kind_e kind_q;
  logic [PHASE_W-1:0] tau0_q;

  // verilator lint_off UNUSEDSIGNAL
  // nearness ignores the cell values
  function automatic logic near(cell_t a, cell_t b);
    logic [ADDR_W-1:0] distance;
    logic [ BIN_W-1:0] bin_step;
    distance = (a.addr > b.addr) ? a.addr - b.addr : b.addr - a.addr;
    bin_step = a.bin - b.bin;
    return distance <= ADDR_W'(2) && (bin_step == 5'd0 || bin_step == 5'd1 || bin_step == 5'd31);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [CELL_W-1:0] bigger(logic [CELL_W-1:0] a, logic [CELL_W-1:0] b);
    return (b > a) ? b : a;
  endfunction

  function automatic cell_t larger(cell_t a, cell_t b);
    cell_t chosen;
    if (!b.valid) begin
      chosen = a;
    end else if (!a.valid) begin
      chosen = b;
    end else begin
      chosen = (b.value > a.value) ? b : a;
    end
    return chosen;
  endfunction

  assign collect  = cell_valid && cell_info.last_window;
  assign box_mode = cell_info.kind == PASS_VERIFY;

  always_comb begin
    for (int unsigned f = 0; f < 2; f++) begin
      inner[f] = cells[f];
      inner[f].valid = collect && cells[f].valid &&
          cells[f].addr >= INNER_LOW && cells[f].addr <= INNER_HIGH;
      in_box[f] = cells[f];
      in_box[f].valid = collect && box_mode && cells[f].valid &&
          cells[f].addr >= BOX_LOW && cells[f].addr <= BOX_HIGH &&
          (cells[f].bin == 5'd31 || cells[f].bin == 5'd0 || cells[f].bin == 5'd1);
    end
  end

  // pair reduction, floor sum and box peak
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate <= '0;
      box_candidate <= '0;
      box_best <= '0;
      pair_sum <= '0;
      pair_sum_valid <= 1'b0;
      floor_low <= '0;
      floor_high <= '0;
      floor_carry <= 1'b0;
    end else if (clear || finish) begin
      candidate <= '0;
      box_candidate <= '0;
      box_best <= '0;
      pair_sum <= '0;
      pair_sum_valid <= 1'b0;
      floor_low <= '0;
      floor_high <= '0;
      floor_carry <= 1'b0;
    end else begin
      candidate <= larger(inner[0], inner[1]);
      box_candidate <= larger(in_box[0], in_box[1]);
      if (box_candidate.valid && (!box_best.valid || box_candidate.value > box_best.value)) begin
        box_best <= box_candidate;
      end
      pair_sum_valid <= collect;
      pair_sum <= (cells[0].valid ? (CELL_W + 1)'(cells[0].value) : '0) +
          (cells[1].valid ? (CELL_W + 1)'(cells[1].value) : '0);

      // the carry of the low word goes up a cycle later to keep one 32-bit add per stage
      floor_carry <= 1'b0;
      if (pair_sum_valid) begin
        {floor_carry, floor_low} <= {1'b0, floor_low} + (FLOOR_LOW_W + 1)'(pair_sum);
      end
      floor_high <= floor_high + FLOOR_HIGH_W'(floor_carry);
    end
  end

  // four-entry peak list, one entry per pipeline stage
  always_comb begin
    incoming[0] = candidate;
    for (int unsigned i = 1; i < LIST; i++) begin
      incoming[i] = carry[i-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < LIST; i++) begin
        entry[i] <= '0;
        carry[i] <= '0;
      end
    end else if (clear || finish) begin
      for (int unsigned i = 0; i < LIST; i++) begin
        entry[i] <= '0;
        carry[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < LIST; i++) begin
        carry[i] <= '0;
        if (incoming[i].valid) begin
          if (!entry[i].valid) begin
            entry[i] <= incoming[i];
          end else if (near(incoming[i], entry[i])) begin
            if (incoming[i].value > entry[i].value) begin
              entry[i] <= incoming[i];
            end
          end else if (incoming[i].value > entry[i].value) begin
            entry[i] <= incoming[i];
            carry[i] <= entry[i];
          end else begin
            carry[i] <= incoming[i];
          end
        end
      end
    end
  end

  // let the list drain before the pass result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain  <= '0;
      kind_q <= PASS_SEARCH;
      tau0_q <= '0;
    end else if (clear) begin
      drain <= '0;
    end else begin
      drain <= {drain[DRAIN-2:0], cell_block_end && cell_info.pass_end && cell_info.last_window};
      if (cell_block_end && cell_info.pass_end) begin
        kind_q <= cell_info.kind;
        tau0_q <= cell_info.tau0;
      end
    end
  end

  assign finish = drain[DRAIN-1];
  assign reference = (kind_q == PASS_VERIFY) ? box_best : entry[0];

  // the list is final one cycle before finish, so the nearness tests are registered in that
  // cycle and the second peak is only a maximum of four values in the finish cycle
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < LIST; i++) begin
      apart[i] <= entry[i].valid && reference.valid && !near(entry[i], reference);
    end
  end

  always_comb begin
    logic [LIST-1:0][CELL_W-1:0] masked;
    for (int unsigned i = 0; i < LIST; i++) begin
      masked[i] = apart[i] ? entry[i].value : '0;
    end
    second = bigger(bigger(masked[0], masked[1]), bigger(masked[2], masked[3]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= finish && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      result <= '{
          kind: kind_q,
          tau0: tau0_q,
          peak: entry[0],
          box: box_best,
          second: second,
          floor: CELL_W'({floor_high, floor_low} >> (LANE_W + BIN_W))
      };
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_list_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry[1].valid |-> entry[0].valid && entry[0].value >= entry[1].value)
  else $error("drn_acq_detect: peak list out of order");
  a_list_sorted_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry[3].valid |-> entry[2].valid && entry[2].value >= entry[3].value)
  else $error("drn_acq_detect: peak list out of order");
  a_quiet_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain != '0 |-> !collect)
  else $error("drn_acq_detect: cells collected while the list drains");
  a_pair_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n)
      cells[0].valid && cells[1].valid |-> cells[1].addr == cells[0].addr + 1'b1)
  else $error("drn_acq_detect: cells of one cycle not adjacent");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
