module drn_ldpc_rank
  import drn_pkg::*;
  import drn_ldpc_pkg::*;
#(
    parameter type TAG_T = logic,
    localparam int unsigned TALLY_W = $clog2(GF_SIZE + 1)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               flush,
    input  logic                               in_valid,
    input  dense_t                             in_metrics,
    input  TAG_T                               in_tag,
    input  logic    [GF_SIZE-1:0]              in_lt,
    input  logic    [GF_SIZE-1:0]              in_eq,
    output logic                               out_valid,
    output dense_t                             out_metrics,
    output TAG_T                               out_tag,
    output logic    [GF_SIZE-1:0]              out_chosen,
    output logic    [GF_SIZE-1:0][TALLY_W-1:0] out_rank,
    output metric_t                            out_largest
);

  localparam int unsigned RANK_STEPS = $clog2(GF_SIZE);
  localparam int unsigned RANK_SPLIT = RANK_STEPS / 2;

  typedef logic [GF_SIZE-1:0] mask_t;
  typedef logic [GF_SIZE-1:0][TALLY_W-1:0] counts_t;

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

  mask_t chosen;

  assign chosen = in_lt | in_eq;

  logic valid_a;
  dense_t metrics_a;
  TAG_T tag_a;
  mask_t chosen_a;
  counts_t partial;
  metric_t largest_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a   <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_a   <= in_valid && !flush;
      out_valid <= valid_a && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      metrics_a <= in_metrics;
      tag_a <= in_tag;
      chosen_a <= chosen;
      partial <= scan(ones_of(chosen), 0, RANK_SPLIT);
      largest_a <= largest_of(in_eq, in_metrics);
    end
    if (valid_a) begin
      out_metrics <= metrics_a;
      out_tag <= tag_a;
      out_chosen <= chosen_a;
      out_rank <= scan(partial, RANK_SPLIT, RANK_STEPS);
      out_largest <= largest_a;
    end
  end

`ifndef SYNTHESIS
  a_rank_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_rank[GF_SIZE-1] == TALLY_W'(LIST_LEN))
  else $error("drn_ldpc_rank: %0d symbols ranked", out_rank[GF_SIZE-1]);
`endif

endmodule
