module drn_ldpc_select
  import drn_pkg::*;
  import drn_ldpc_pkg::*;
#(
    parameter type TAG_T = logic
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   flush,
    input  logic   in_valid,
    input  dense_t in_metrics,
    input  TAG_T   in_tag,
    output logic   out_valid,
    output list_t  out_list,
    output TAG_T   out_tag
);

  localparam int unsigned KEY_W = MET_W + GF_BITS;
  localparam int unsigned TALLY_W = $clog2(GF_SIZE + 1);

  typedef logic [GF_SIZE-1:0] mask_t;
  typedef logic [GF_SIZE-1:0][TALLY_W-1:0] counts_t;

  // compact into list order
  function automatic list_t compact(mask_t chosen, counts_t rank, dense_t metrics,
                                    metric_t largest);
    list_t list;
    list = '0;
    list.max = largest;
    for (int unsigned p = 0; p < LIST_LEN; p++) begin
      for (int unsigned s = 0; s < GF_SIZE; s++) begin
        if (chosen[s] && rank[s] == TALLY_W'(p + 1)) begin
          list.entries[p].symbol = list.entries[p].symbol | gf_t'(s);
          list.entries[p].metric = list.entries[p].metric | metrics[s];
        end
      end
    end
    return list;
  endfunction

  // the list maximum takes no part
  // verilator lint_off UNUSEDSIGNAL
  function automatic metric_t smallest_of(list_t list);
    // verilator lint_on UNUSEDSIGNAL
    metric_t [LIST_LEN-1:0] level;
    for (int unsigned p = 0; p < LIST_LEN; p++) begin
      level[p] = list.entries[p].metric;
    end
    for (int unsigned width = LIST_LEN / 2; width >= 1; width = width / 2) begin
      for (int unsigned p = 0; p < width; p++) begin
        level[p] = (level[2*p+1] < level[2*p]) ? level[2*p+1] : level[2*p];
      end
    end
    return level[0];
  endfunction

  function automatic list_t normalize(list_t list, metric_t smallest);
    list_t result;
    result = list;
    result.max = list.max - smallest;
    for (int unsigned p = 0; p < LIST_LEN; p++) begin
      result.entries[p].metric = list.entries[p].metric - smallest;
    end
    return result;
  endfunction

  // data registers load only with their stage valid, so an idle decoder holds still
  // radix search for the 16th smallest key
  logic [KEY_W:0] radix_valid;
  // packed so that synthesis keeps the stages as flops rather than inferring a memory
  dense_t [KEY_W:0] radix_metrics;
  TAG_T [KEY_W:0] radix_tag;
  mask_t [KEY_W:0] radix_lt;
  mask_t [KEY_W:0] radix_eq;
  logic [KEY_W:0][TALLY_W-1:0] radix_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      radix_valid[0] <= 1'b0;
    end else begin
      radix_valid[0] <= in_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      radix_metrics[0] <= in_metrics;
      radix_tag[0] <= in_tag;
      radix_lt[0] <= '0;
      radix_eq[0] <= '1;
      radix_count[0] <= '0;
    end
  end

  for (genvar stage = 0; stage < KEY_W; stage++) begin : g_radix
    drn_ldpc_radix #(
        .TAG_T(TAG_T),
        .BIT  (KEY_W - 1 - stage)
    ) u_radix (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (flush),
        .in_valid   (radix_valid[stage]),
        .in_metrics (radix_metrics[stage]),
        .in_tag     (radix_tag[stage]),
        .in_lt      (radix_lt[stage]),
        .in_eq      (radix_eq[stage]),
        .in_count   (radix_count[stage]),
        .out_valid  (radix_valid[stage+1]),
        .out_metrics(radix_metrics[stage+1]),
        .out_tag    (radix_tag[stage+1]),
        .out_lt     (radix_lt[stage+1]),
        .out_eq     (radix_eq[stage+1]),
        .out_count  (radix_count[stage+1])
    );
  end

  // rank the selected symbols
  logic rank_valid;
  dense_t rank_metrics;
  TAG_T rank_tag;
  mask_t rank_chosen;
  counts_t rank_full;
  metric_t rank_largest;

  drn_ldpc_rank #(
      .TAG_T(TAG_T)
  ) u_rank (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (radix_valid[KEY_W]),
      .in_metrics (radix_metrics[KEY_W]),
      .in_tag     (radix_tag[KEY_W]),
      .in_lt      (radix_lt[KEY_W]),
      .in_eq      (radix_eq[KEY_W]),
      .out_valid  (rank_valid),
      .out_metrics(rank_metrics),
      .out_tag    (rank_tag),
      .out_chosen (rank_chosen),
      .out_rank   (rank_full),
      .out_largest(rank_largest)
  );

  // compact
  logic  pack_valid;
  list_t pack_list;
  TAG_T  pack_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_valid <= 1'b0;
    end else begin
      pack_valid <= rank_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (rank_valid) begin
      pack_list <= compact(rank_chosen, rank_full, rank_metrics, rank_largest);
      pack_tag  <= rank_tag;
    end
  end

  // smallest metric
  logic min_valid;
  list_t min_list;
  TAG_T min_tag;
  metric_t min_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_valid <= 1'b0;
    end else begin
      min_valid <= pack_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (pack_valid) begin
      min_list  <= pack_list;
      min_tag   <= pack_tag;
      min_value <= smallest_of(pack_list);
    end
  end

  // normalize
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= min_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (min_valid) begin
      out_list <= normalize(min_list, min_value);
      out_tag  <= min_tag;
    end
  end

`ifndef SYNTHESIS
  a_one_at_threshold :
  assert property (@(posedge clk) disable iff (!rst_n) radix_valid[KEY_W] |-> $onehot(
      radix_eq[KEY_W]
  ))
  else $error("drn_ldpc_select: threshold not unique");
  a_list_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      radix_valid[KEY_W] |-> radix_count[KEY_W] == TALLY_W'(LIST_LEN - 1))
  else $error("drn_ldpc_select: selection is not 16 entries");
`endif

endmodule
