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
  localparam int unsigned RANK_STEPS = $clog2(GF_SIZE);
  localparam int unsigned RANK_SPLIT = RANK_STEPS / 2;

  typedef logic [GF_SIZE-1:0] mask_t;
  typedef logic [GF_SIZE-1:0][TALLY_W-1:0] counts_t;

  function automatic logic [TALLY_W-1:0] popcount(mask_t mask);
    logic [TALLY_W-1:0] total;
    total = '0;
    for (int unsigned s = 0; s < GF_SIZE; s++) begin
      total = total + TALLY_W'(mask[s]);
    end
    return total;
  endfunction

  // the low GF_BITS bits of a key are the symbol itself
  function automatic mask_t key_bits(dense_t metrics, int unsigned b);
    mask_t bits;
    for (int unsigned s = 0; s < GF_SIZE; s++) begin
      if (b >= GF_BITS) begin
        bits[s] = metrics[s][b-GF_BITS];
      end else begin
        bits[s] = s[b];
      end
    end
    return bits;
  endfunction

  // inclusive prefix counts, steps [first, last) of a log-depth scan
  function automatic counts_t scan(counts_t counts, int unsigned first, int unsigned last);
    counts_t result;
    result = counts;
    for (int unsigned step = first; step < last; step++) begin
      counts_t previous;
      previous = result;
      for (int unsigned s = 0; s < GF_SIZE; s++) begin
        if (s >= (1 << step)) begin
          result[s] = previous[s] + previous[s-(1<<step)];
        end
      end
    end
    return result;
  endfunction

  typedef struct packed {
    mask_t lt;
    mask_t eq;
    logic [TALLY_W-1:0] count;
  } radix_t;

  // keys with a zero in this bit are taken while fewer than LIST_LEN lie below them
  function automatic radix_t radix_step(radix_t state, mask_t bits);
    mask_t zeros;
    logic [TALLY_W-1:0] below;
    radix_t next;
    zeros = state.eq & ~bits;
    below = state.count + popcount(zeros);
    if (below < TALLY_W'(LIST_LEN)) begin
      next = '{lt: state.lt | zeros, eq: state.eq & ~zeros, count: below};
    end else begin
      next = '{lt: state.lt, eq: zeros, count: state.count};
    end
    return next;
  endfunction

  function automatic counts_t ones_of(mask_t mask);
    counts_t ones;
    for (int unsigned s = 0; s < GF_SIZE; s++) begin
      ones[s] = TALLY_W'(mask[s]);
    end
    return ones;
  endfunction

  function automatic metric_t largest_of(mask_t mask, dense_t metrics);
    metric_t largest;
    largest = '0;
    for (int unsigned s = 0; s < GF_SIZE; s++) begin
      if (mask[s]) begin
        largest = largest | metrics[s];
      end
    end
    return largest;
  endfunction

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
  logic   [KEY_W:0] radix_valid;
  // packed so that synthesis keeps the stages as flops rather than inferring a memory
  dense_t [KEY_W:0] radix_metrics;
  TAG_T   [KEY_W:0] radix_tag;
  radix_t [KEY_W:0] radix;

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
      radix[0] <= '{lt: '0, eq: '1, count: '0};
    end
  end

  for (genvar stage = 0; stage < KEY_W; stage++) begin : g_radix
    localparam int unsigned BIT = KEY_W - 1 - stage;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        radix_valid[stage+1] <= 1'b0;
      end else begin
        radix_valid[stage+1] <= radix_valid[stage] && !flush;
      end
    end

    always_ff @(posedge clk) begin
      if (radix_valid[stage]) begin
        radix_metrics[stage+1] <= radix_metrics[stage];
        radix_tag[stage+1] <= radix_tag[stage];
        radix[stage+1] <= radix_step(radix[stage], key_bits(radix_metrics[stage], BIT));
      end
    end
  end

  // rank the selected symbols
  mask_t chosen;

  assign chosen = radix[KEY_W].lt | radix[KEY_W].eq;

  logic rank_valid_a;
  logic rank_valid_b;
  dense_t rank_metrics_a;
  dense_t rank_metrics_b;
  TAG_T rank_tag_a;
  TAG_T rank_tag_b;
  mask_t rank_chosen_a;
  mask_t rank_chosen_b;
  counts_t rank_partial;
  counts_t rank_full;
  metric_t rank_largest_a;
  metric_t rank_largest_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_valid_a <= 1'b0;
      rank_valid_b <= 1'b0;
    end else begin
      rank_valid_a <= radix_valid[KEY_W] && !flush;
      rank_valid_b <= rank_valid_a && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (radix_valid[KEY_W]) begin
      rank_metrics_a <= radix_metrics[KEY_W];
      rank_tag_a <= radix_tag[KEY_W];
      rank_chosen_a <= chosen;
      rank_partial <= scan(ones_of(chosen), 0, RANK_SPLIT);
      rank_largest_a <= largest_of(radix[KEY_W].eq, radix_metrics[KEY_W]);
    end
    if (rank_valid_a) begin
      rank_metrics_b <= rank_metrics_a;
      rank_tag_b <= rank_tag_a;
      rank_chosen_b <= rank_chosen_a;
      rank_full <= scan(rank_partial, RANK_SPLIT, RANK_STEPS);
      rank_largest_b <= rank_largest_a;
    end
  end

  // compact
  logic  pack_valid;
  list_t pack_list;
  TAG_T  pack_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_valid <= 1'b0;
    end else begin
      pack_valid <= rank_valid_b && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (rank_valid_b) begin
      pack_list <= compact(rank_chosen_b, rank_full, rank_metrics_b, rank_largest_b);
      pack_tag  <= rank_tag_b;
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
      radix[KEY_W].eq
  ))
  else $error("drn_ldpc_select: threshold not unique");
  a_list_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      radix_valid[KEY_W] |-> radix[KEY_W].count == TALLY_W'(LIST_LEN - 1))
  else $error("drn_ldpc_select: selection is not 16 entries");
`endif

endmodule
