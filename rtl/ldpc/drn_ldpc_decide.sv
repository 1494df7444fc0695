module drn_ldpc_decide
  import drn_pkg::*;
  import drn_ldpc_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 in_valid,
    input  list_t                in_list,
    input  logic  [   VAR_W-1:0] in_column,
    input  gf_t                  in_coef,
    input  logic  [   ROW_W-1:0] in_row,
    input  logic  [OFFSET_W-1:0] offset,
    input  soft_t                intrinsic_rdata,
    input  list_t                first_rdata,
    output logic  [   VAR_W-1:0] first_column,
    input  logic  [   ROW_W-1:0] first_row,
    input  gf_t                  first_coef,
    output logic                 out_valid,
    output gf_t                  out_symbol,
    output logic  [   VAR_W-1:0] out_column,
    output gf_t                  out_coef,
    output logic  [   ROW_W-1:0] out_row,
    output logic  [   ROW_W-1:0] out_first_row,
    output gf_t                  out_first_coef
);

  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_SIZE = GF_SIZE / GROUPS;

  typedef struct packed {
    metric_t metric;
    gf_t symbol;
  } best_t;

  typedef struct packed {
    logic [VAR_W-1:0] column;
    gf_t coef;
    logic [ROW_W-1:0] row;
  } info_t;

  // a holds the lower symbols, so it wins a tie
  function automatic best_t better(best_t a, best_t b);
    return (b.metric < a.metric) ? b : a;
  endfunction

  function automatic best_t best_of_eight(best_t [GROUPS-1:0] item);
    best_t [GROUPS/2-1:0] pairs;
    best_t [GROUPS/4-1:0] quads;
    for (int unsigned i = 0; i < GROUPS / 2; i++) begin
      pairs[i] = better(item[2*i], item[2*i+1]);
    end
    for (int unsigned i = 0; i < GROUPS / 4; i++) begin
      quads[i] = better(pairs[2*i], pairs[2*i+1]);
    end
    return better(quads[0], quads[1]);
  endfunction

  function automatic dense_t total_of(dense_t intrinsic_metrics, dense_t first, dense_t own);
    dense_t total;
    for (int unsigned x = 0; x < GF_SIZE; x++) begin
      total[x] = sat_add(sat_add(intrinsic_metrics[x], first[x]), own[x]);
    end
    return total;
  endfunction

  function automatic best_t [GROUPS-1:0] groups_of(dense_t total);
    best_t [GROUPS-1:0] best;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      best_t [GROUP_SIZE-1:0] members;
      for (int unsigned i = 0; i < GROUP_SIZE; i++) begin
        members[i] = '{metric: total[g*GROUP_SIZE+i], symbol: gf_t'(g * GROUP_SIZE + i)};
      end
      best[g] = best_of_eight(members);
    end
    return best;
  endfunction

  function automatic gf_t winner(best_t [GROUPS-1:0] groups);
    // only the symbol of the winner is used
    // verilator lint_off UNUSEDSIGNAL
    best_t overall;
    // verilator lint_on UNUSEDSIGNAL
    overall = best_of_eight(groups);
    return overall.symbol;
  endfunction

  logic app1_valid;
  list_t app1_list;
  info_t app1_edge;
  logic app2_valid;
  dense_t app2_intrinsic;
  dense_t app2_first;
  dense_t app2_own;
  info_t app2_edge;
  logic app3_valid;
  dense_t app3_total;
  info_t app3_edge;
  logic app4_valid;
  best_t [GROUPS-1:0] app4_groups;
  logic [VAR_W-1:0] app4_column;
  gf_t app4_coef;
  logic [ROW_W-1:0] app4_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app1_valid <= 1'b0;
      app2_valid <= 1'b0;
      app3_valid <= 1'b0;
      app4_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      app1_valid <= in_valid && !flush;
      app2_valid <= app1_valid && !flush;
      app3_valid <= app2_valid && !flush;
      app4_valid <= app3_valid && !flush;
      out_valid  <= app4_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      app1_list <= in_list;
      app1_edge <= '{column: in_column, coef: in_coef, row: in_row};
    end
    if (app1_valid) begin
      app2_intrinsic <= intrinsic(intrinsic_rdata);
      app2_edge <= app1_edge;
    end
    if (app2_valid) begin
      app3_total <= total_of(app2_intrinsic, app2_first, app2_own);
      app3_edge  <= app2_edge;
    end
    if (app3_valid) begin
      app4_groups <= groups_of(app3_total);
      app4_column <= app3_edge.column;
      app4_coef <= app3_edge.coef;
      app4_row <= app3_edge.row;
    end
    if (app4_valid) begin
      out_symbol <= winner(app4_groups);
      out_column <= app4_column;
      out_coef <= app4_coef;
      out_row <= app4_row;
      out_first_row <= first_row;
      out_first_coef <= first_coef;
    end
  end

  drn_ldpc_expand u_expand_first (
      .clk      (clk),
      .load     (app1_valid),
      .clear    (1'b0),
      .list     (first_rdata),
      .offset   (offset),
      .out_dense(app2_first)
  );

  drn_ldpc_expand u_expand_own (
      .clk      (clk),
      .load     (app1_valid),
      .clear    (1'b0),
      .list     (app1_list),
      .offset   (offset),
      .out_dense(app2_own)
  );

  assign first_column = app4_column;

endmodule
