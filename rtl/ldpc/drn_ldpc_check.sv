module drn_ldpc_check
  import drn_pkg::*;
  import drn_ldpc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic                         start,
    input  logic   [       OFFSET_W-1:0] offset,
    input  logic                         in_valid,
    input  list_t  [LDPC_ROW_WEIGHT-1:0] in_lists,
    input  edge_t  [LDPC_ROW_WEIGHT-1:0] in_edges,
    output logic                         out_valid,
    output dense_t [LDPC_ROW_WEIGHT-1:0] out_dense,
    output edge_t  [LDPC_ROW_WEIGHT-1:0] out_edges
);

  localparam int unsigned WEIGHT = LDPC_ROW_WEIGHT;
  localparam int unsigned STEP_W = $clog2(LIST_LEN);

  typedef entry_t [LIST_LEN-1:0] entries_t;

  logic [STEP_W-1:0] step;
  logic first;

  // entry 0 is combined in the cycle after start and entry 15 in the next start cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
    end else if (start) begin
      step <= '0;
    end else begin
      step <= step + 1'b1;
    end
  end

  assign first = step == '0;

  // a = u0 with u1, b = u2 with u3
  logic fwd_valid;
  entries_t [WEIGHT-1:0] fwd_shift;
  entries_t [WEIGHT-1:0] fwd_lists;
  dense_t fwd_dense1;
  dense_t fwd_dense3;
  edge_t [WEIGHT-1:0] fwd_edges;

  // output k combines the three other edges
  logic out_stage_valid;
  entries_t [WEIGHT-1:0] back_shift;
  dense_t back_a;
  dense_t back_b;
  edge_t [WEIGHT-1:0] back_edges;
  logic back_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid <= 1'b0;
      back_valid <= 1'b0;
      out_stage_valid <= 1'b0;
    end else if (flush) begin
      fwd_valid <= 1'b0;
      back_valid <= 1'b0;
      out_stage_valid <= 1'b0;
    end else if (start) begin
      fwd_valid <= in_valid;
      back_valid <= fwd_valid;
      out_stage_valid <= back_valid;
    end
  end

  drn_ldpc_expand u_expand1 (
      .clk      (clk),
      .load     (start),
      .clear    (1'b0),
      .list     (in_lists[1]),
      .offset   (offset),
      .out_dense(fwd_dense1)
  );

  drn_ldpc_expand u_expand3 (
      .clk      (clk),
      .load     (start),
      .clear    (1'b0),
      .list     (in_lists[3]),
      .offset   (offset),
      .out_dense(fwd_dense3)
  );

  // accumulators
  drn_ldpc_combine u_combine_a (
      .clk       (clk),
      .accumulate(fwd_valid),
      .load      (start),
      .first     (first),
      .entry     (fwd_shift[0][0]),
      .other     (fwd_dense1),
      .out_dense (back_a)
  );

  drn_ldpc_combine u_combine_b (
      .clk       (clk),
      .accumulate(fwd_valid),
      .load      (start),
      .first     (first),
      .entry     (fwd_shift[2][0]),
      .other     (fwd_dense3),
      .out_dense (back_b)
  );

  // output k takes its partner k ^ 1 with the accumulator of the other pair
  for (genvar k = 0; k < WEIGHT; k++) begin : g_out
    drn_ldpc_combine u_combine (
        .clk       (clk),
        .accumulate(back_valid),
        .load      (start),
        .first     (first),
        .entry     (back_shift[k^1][0]),
        .other     (k < WEIGHT / 2 ? back_b : back_a),
        .out_dense (out_dense[k])
    );
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int unsigned k = 0; k < WEIGHT; k++) begin
        fwd_shift[k]  <= in_lists[k].entries;
        fwd_lists[k]  <= in_lists[k].entries;
        back_shift[k] <= fwd_lists[k];
      end
      fwd_edges  <= in_edges;
      back_edges <= fwd_edges;
      out_edges  <= back_edges;
    end else begin
      for (int unsigned k = 0; k < WEIGHT; k++) begin
        if (fwd_valid) begin
          fwd_shift[k] <= fwd_shift[k] >> $bits(entry_t);
        end
        if (back_valid) begin
          back_shift[k] <= back_shift[k] >> $bits(entry_t);
        end
      end
    end
  end

  assign out_valid = out_stage_valid;

`ifndef SYNTHESIS
  logic [STEP_W:0] since_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= '0;
    end else if (start) begin
      since_start <= '0;
    end else if (since_start != '1) begin
      since_start <= since_start + 1'b1;
    end
  end

  a_slot_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && (fwd_valid || back_valid) |-> since_start == (STEP_W + 1)'(LIST_LEN - 1))
  else $error("drn_ldpc_check: row slot is not %0d cycles", LIST_LEN);
`endif

endmodule
