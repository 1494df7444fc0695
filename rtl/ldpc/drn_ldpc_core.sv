module drn_ldpc_core
  import drn_pkg::*;
  import drn_ldpc_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    flush,
    input  logic                                    load_start,
    input  logic                                    polarity,
    input  logic                                    rsp_valid,
    input  logic         [ GF_BITS-1:0][SOFT_W-1:0] rsp_llr,
    output logic                                    load_done,
    input  logic                                    decode_start,
    input  logic         [  ITER_W-1:0]             limit,
    input  logic         [OFFSET_W-1:0]             offset,
    output logic                                    decode_done,
    output logic                                    converged,
    output logic         [  ITER_W-1:0]             iterations,
    output gf_t          [  LDPC_K-1:0]             decisions,
    output logic                                    edge_re,
    output logic         [  EDGE_W-1:0]             edge_addr,
    input  table_entry_t                            edge_entry,
    input  logic                                    edge_second,
    output logic         [   VAR_W-1:0]             first_column,
    input  logic         [   ROW_W-1:0]             first_row,
    input  gf_t                                     first_coef
);

  localparam int unsigned WEIGHT = LDPC_ROW_WEIGHT;
  localparam int unsigned K_W = $clog2(WEIGHT);
  localparam int unsigned SLOTS = LDPC_ROWS + 4;
  localparam int unsigned LAST_OUT = (LDPC_ROWS + 3) * SLOT_CYCLES + WEIGHT;
  localparam int unsigned OUT_TAIL = SELECT_LATENCY + 7;
  localparam int unsigned ITER_CYCLES = LAST_OUT + OUT_TAIL + 1;
  localparam int unsigned CYCLE_W = $clog2(ITER_CYCLES);
  localparam int unsigned SLOT_INDEX_W = CYCLE_W - SLOT_PHASE_W;

  typedef struct packed {
    edge_t ctx;
    logic [K_W-1:0] k;
    logic parity;
  } vn_tag_t;

  typedef struct packed {
    logic [VAR_W-1:0] column;
    gf_t coef;
    logic [ROW_W-1:0] row;
  } app_info_t;

  function automatic logic [MSG_ADDR_W-1:0] message_addr(logic [VAR_W-1:0] column, logic second);
    return {column, second};
  endfunction

  function automatic soft_t soft_of(logic [GF_BITS-1:0][SOFT_W-1:0] llr, logic invert);
    soft_t result;
    for (int unsigned b = 0; b < GF_BITS; b++) begin
      logic signed [SOFT_W-1:0] value;
      value = llr[b];
      if (value == {1'b1, {(SOFT_W - 1) {1'b0}}}) begin
        value = value + 1'b1;
      end
      if (invert) begin
        value = -value;
      end
      result.hard[b] = value[SOFT_W-1];
      result.magnitude[b] = value[SOFT_W-1] ? MAG_W'(-value) : value[SOFT_W-2:0];
    end
    return result;
  endfunction

  function automatic list_t scale(list_t list, gf_t factor);
    list_t result;
    result = list;
    for (int unsigned i = 0; i < LIST_LEN; i++) begin
      result.entries[i].symbol = gf_mul(list.entries[i].symbol, factor);
    end
    return result;
  endfunction

  // iteration control
  logic running;
  logic [ITER_W-1:0] iter;
  logic [ITER_W-1:0] iter_limit;
  logic [OFFSET_W-1:0] iter_offset;
  logic [CYCLE_W-1:0] cycle;
  logic [SLOT_INDEX_W-1:0] slot;
  logic [SLOT_PHASE_W-1:0] phase;
  logic iter_end;
  logic syndrome_zero;
  logic write_bank;

  assign slot = cycle[CYCLE_W-1:SLOT_PHASE_W];
  assign phase = cycle[SLOT_PHASE_W-1:0];
  assign iter_end = running && cycle == CYCLE_W'(ITER_CYCLES - 1);
  assign write_bank = iter[0];

  logic [LDPC_ROWS-1:0][GF_BITS-1:0] syndrome;

  assign syndrome_zero = syndrome == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running     <= 1'b0;
      iter        <= '0;
      iter_limit  <= '0;
      iter_offset <= '0;
      cycle       <= '0;
      decode_done <= 1'b0;
      converged   <= 1'b0;
      iterations  <= '0;
    end else begin
      decode_done <= 1'b0;
      if (flush) begin
        running <= 1'b0;
        cycle   <= '0;
      end else if (decode_start) begin
        running     <= 1'b1;
        iter        <= '0;
        iter_limit  <= limit;
        iter_offset <= offset;
        cycle       <= '0;
        converged   <= 1'b0;
        iterations  <= '0;
      end else if (iter_end) begin
        cycle <= '0;
        if (syndrome_zero || iter + 1'b1 == iter_limit) begin
          running     <= 1'b0;
          decode_done <= 1'b1;
          converged   <= syndrome_zero;
          iterations  <= iter + 1'b1;
        end else begin
          iter <= iter + 1'b1;
        end
      end else if (running) begin
        cycle <= cycle + 1'b1;
      end
    end
  end

  // soft values from the codeword
  logic load_valid;
  soft_t load_soft;
  logic [VAR_W-1:0] load_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_index <= '0;
      load_done  <= 1'b0;
    end else begin
      load_valid <= rsp_valid && !flush && !load_start;
      if (load_start || flush) begin
        load_index <= '0;
        load_done  <= 1'b0;
      end else if (load_valid) begin
        load_index <= load_index + 1'b1;
        if (load_index == VAR_W'(LDPC_N - 1)) begin
          load_done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      load_soft <= soft_of(rsp_llr, polarity);
    end
  end

  // variable nodes
  logic vn_issue;
  logic [EDGE_W-1:0] vn_edge;
  logic vn1_valid;
  logic [K_W-1:0] vn1_k;
  logic [ROW_W-1:0] vn1_row;
  logic vn2_valid;
  vn_tag_t vn2_tag;
  logic vn3_valid;
  vn_tag_t vn3_tag;
  dense_t vn3_intrinsic;
  dense_t vn3_message;
  dense_t vn_sum;
  logic first_iter;

  assign vn_issue = running && slot < SLOT_INDEX_W'(LDPC_ROWS) && phase < SLOT_PHASE_W'(WEIGHT);
  assign vn_edge = EDGE_W'({slot, phase[K_W-1:0]});
  assign edge_re = vn_issue;
  assign edge_addr = vn_edge;
  assign first_iter = iter == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vn1_valid <= 1'b0;
      vn2_valid <= 1'b0;
      vn3_valid <= 1'b0;
    end else begin
      vn1_valid <= vn_issue && !flush;
      vn2_valid <= vn1_valid && !flush;
      vn3_valid <= vn2_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    vn1_k <= phase[K_W-1:0];
    vn1_row <= ROW_W'(slot);
    vn2_tag.ctx.column <= VAR_W'(edge_entry.column);
    vn2_tag.ctx.coef <= edge_entry.coef;
    vn2_tag.ctx.inverse <= edge_entry.inverse;
    vn2_tag.ctx.second <= edge_second;
    vn2_tag.ctx.row <= vn1_row;
    vn2_tag.k <= vn1_k;
    vn2_tag.parity <= vn1_row[0];
    vn3_tag <= vn2_tag;
  end

  // message and intrinsic stores
  logic [1:0] bank_re;
  logic [1:0][MSG_ADDR_W-1:0] bank_raddr;
  list_t [1:0] bank_rdata;
  logic bank_we;
  logic [MSG_ADDR_W-1:0] bank_waddr;
  list_t bank_wdata;

  logic [VAR_W-1:0] vn_intrinsic_raddr;
  soft_t vn_intrinsic_rdata;
  logic app_read;
  logic [VAR_W-1:0] app_intrinsic_raddr;
  soft_t app_intrinsic_rdata;
  logic [MSG_ADDR_W-1:0] app_message_raddr;
  logic vn_message_read;
  logic [MSG_ADDR_W-1:0] vn_message_raddr;

  assign vn_intrinsic_raddr = VAR_W'(edge_entry.column);
  assign vn_message_read = vn1_valid && !first_iter;
  assign vn_message_raddr = message_addr(VAR_W'(edge_entry.column), !edge_second);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic is_write_bank;

    assign is_write_bank = write_bank == 1'(bank);
    assign bank_re[bank] = is_write_bank ? app_read : vn_message_read;
    assign bank_raddr[bank] = is_write_bank ? app_message_raddr : vn_message_raddr;

    drn_ram_1r1w #(
        .T    (list_t),
        .DEPTH(2 * LDPC_N)
    ) u_messages (
        .clk  (clk),
        .we   (bank_we && is_write_bank),
        .waddr(bank_waddr),
        .wdata(bank_wdata),
        .re   (bank_re[bank]),
        .raddr(bank_raddr[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // two copies so the variable and decision paths read in the same cycle
  drn_ram_1r1w #(
      .T    (soft_t),
      .DEPTH(LDPC_N)
  ) u_intrinsic_vn (
      .clk  (clk),
      .we   (load_valid),
      .waddr(load_index),
      .wdata(load_soft),
      .re   (vn1_valid),
      .raddr(vn_intrinsic_raddr),
      .rdata(vn_intrinsic_rdata)
  );

  drn_ram_1r1w #(
      .T    (soft_t),
      .DEPTH(LDPC_N)
  ) u_intrinsic_app (
      .clk  (clk),
      .we   (load_valid),
      .waddr(load_index),
      .wdata(load_soft),
      .re   (app_read),
      .raddr(app_intrinsic_raddr),
      .rdata(app_intrinsic_rdata)
  );

  always_ff @(posedge clk) begin
    if (vn2_valid) begin
      vn3_intrinsic <= intrinsic(vn_intrinsic_rdata);
    end
  end

  drn_ldpc_expand u_expand_vn (
      .clk      (clk),
      .load     (vn2_valid),
      .clear    (first_iter),
      .list     (bank_rdata[!write_bank]),
      .offset   (iter_offset),
      .out_dense(vn3_message)
  );

  always_comb begin
    for (int unsigned x = 0; x < GF_SIZE; x++) begin
      vn_sum[x] = sat_add(vn3_intrinsic[x], vn3_message[x]);
    end
  end

  // variable-to-check selection
  logic select_out_valid;
  list_t select_out_list;
  vn_tag_t select_out_tag;

  drn_ldpc_select #(
      .TAG_T(vn_tag_t)
  ) u_select_vn (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (vn3_valid),
      .in_metrics(vn_sum),
      .in_tag    (vn3_tag),
      .out_valid (select_out_valid),
      .out_list  (select_out_list),
      .out_tag   (select_out_tag)
  );

  // variable-to-check lists, double buffered by row parity
  list_t [1:0][WEIGHT-1:0] vn_lists;
  edge_t [1:0][WEIGHT-1:0] vn_edges;

  always_ff @(posedge clk) begin
    if (select_out_valid) begin
      vn_lists[select_out_tag.parity][select_out_tag.k] <= scale(
          select_out_list, select_out_tag.ctx.coef
      );
      vn_edges[select_out_tag.parity][select_out_tag.k] <= select_out_tag.ctx;
    end
  end

  // check nodes
  logic check_start;
  logic check_in_valid;
  logic check_out_valid;
  dense_t [WEIGHT-1:0] check_out_dense;
  edge_t [WEIGHT-1:0] check_out_edges;

  assign check_start = running && phase == '0 && slot < SLOT_INDEX_W'(SLOTS);
  assign check_in_valid = slot >= SLOT_INDEX_W'(2) && slot < SLOT_INDEX_W'(LDPC_ROWS + 2);

  drn_ldpc_check u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .start    (check_start),
      .offset   (iter_offset),
      .in_valid (check_in_valid),
      .in_lists (vn_lists[slot[0]]),
      .in_edges (vn_edges[slot[0]]),
      .out_valid(check_out_valid),
      .out_dense(check_out_dense),
      .out_edges(check_out_edges)
  );

  // check-to-variable lists
  logic out_issue;
  logic [K_W-1:0] out_k;
  edge_t out_issue_tag;
  logic out_valid;
  list_t out_list;
  edge_t out_tag;
  logic cn_valid;
  list_t cn_list;
  app_info_t cn_edge;
  logic cn_second;

  // the check outputs change at phase 0, so they are taken in phases 1 to 4
  assign out_k = K_W'(phase - 1'b1);
  assign out_issue = running && check_out_valid && phase != '0 &&
      phase <= SLOT_PHASE_W'(WEIGHT) && slot < SLOT_INDEX_W'(SLOTS);
  assign out_issue_tag = check_out_edges[out_k];

  drn_ldpc_select #(
      .TAG_T(edge_t)
  ) u_select_cn (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (out_issue),
      .in_metrics(check_out_dense[out_k]),
      .in_tag    (out_issue_tag),
      .out_valid (out_valid),
      .out_list  (out_list),
      .out_tag   (out_tag)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cn_valid <= 1'b0;
    end else begin
      cn_valid <= out_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      cn_list   <= scale(out_list, out_tag.inverse);
      cn_edge   <= '{column: out_tag.column, coef: out_tag.coef, row: out_tag.row};
      cn_second <= out_tag.second;
    end
  end

  assign bank_we = cn_valid;
  assign bank_waddr = message_addr(cn_edge.column, cn_second);
  assign bank_wdata = cn_list;
  assign app_read = cn_valid && cn_second;
  assign app_message_raddr = message_addr(cn_edge.column, 1'b0);
  assign app_intrinsic_raddr = cn_edge.column;

  // decision on the second edge of each column
  logic app5_valid;
  gf_t app5_symbol;
  logic [VAR_W-1:0] app5_column;
  gf_t app5_coef;
  logic [ROW_W-1:0] app5_row;
  logic [ROW_W-1:0] app5_first_row;
  gf_t app5_first_coef;

  drn_ldpc_decide u_decide (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .in_valid       (app_read),
      .in_list        (cn_list),
      .in_column      (cn_edge.column),
      .in_coef        (cn_edge.coef),
      .in_row         (cn_edge.row),
      .offset         (iter_offset),
      .intrinsic_rdata(app_intrinsic_rdata),
      .first_rdata    (bank_rdata[write_bank]),
      .first_column   (first_column),
      .first_row      (first_row),
      .first_coef     (first_coef),
      .out_valid      (app5_valid),
      .out_symbol     (app5_symbol),
      .out_column     (app5_column),
      .out_coef       (app5_coef),
      .out_row        (app5_row),
      .out_first_row  (app5_first_row),
      .out_first_coef (app5_first_coef)
  );

  // syndrome and decisions
  gf_t own_term;
  gf_t first_term;

  assign own_term   = gf_mul(app5_coef, app5_symbol);
  assign first_term = gf_mul(app5_first_coef, app5_symbol);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syndrome <= '0;
    end else if (decode_start || iter_end) begin
      syndrome <= '0;
    end else if (app5_valid && !flush) begin
      for (int unsigned r = 0; r < LDPC_ROWS; r++) begin
        syndrome[r] <= syndrome[r] ^ ((ROW_W'(r) == app5_row) ? own_term : '0) ^
            ((ROW_W'(r) == app5_first_row) ? first_term : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (app5_valid && app5_column < VAR_W'(LDPC_K)) begin
      decisions[app5_column] <= app5_symbol;
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) decode_start |-> !running)
  else $error("drn_ldpc_core: decode started while running");
  a_limit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_start |-> limit >= ITER_W'(1) && limit <= ITER_W'(LDPC_MAX_ITER))
  else $error("drn_ldpc_core: iteration limit out of range");
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !running)
  else $error("drn_ldpc_core: response while decoding");
  a_write_drained :
  assert property (@(posedge clk) disable iff (!rst_n) iter_end |-> !cn_valid && !app5_valid)
  else $error("drn_ldpc_core: iteration ended with messages in flight");
  a_list_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_out_valid |->
      ROW_W'(slot) == select_out_tag.ctx.row || ROW_W'(slot) == select_out_tag.ctx.row + 1'b1)
  else $error("drn_ldpc_core: variable list late for its check slot");
`endif

endmodule
