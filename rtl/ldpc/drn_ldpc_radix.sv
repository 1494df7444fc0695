module drn_ldpc_radix
  import drn_pkg::*;
  import drn_ldpc_pkg::*;
#(
    parameter type TAG_T = logic,
    parameter int unsigned BIT = 0,
    localparam int unsigned TALLY_W = $clog2(GF_SIZE + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 in_valid,
    input  dense_t               in_metrics,
    input  TAG_T                 in_tag,
    input  logic   [GF_SIZE-1:0] in_lt,
    input  logic   [GF_SIZE-1:0] in_eq,
    input  logic   [TALLY_W-1:0] in_count,
    output logic                 out_valid,
    output dense_t               out_metrics,
    output TAG_T                 out_tag,
    output logic   [GF_SIZE-1:0] out_lt,
    output logic   [GF_SIZE-1:0] out_eq,
    output logic   [TALLY_W-1:0] out_count
);

  typedef logic [GF_SIZE-1:0] mask_t;

  typedef struct packed {
    mask_t lt;
    mask_t eq;
    logic [TALLY_W-1:0] count;
  } radix_t;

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

  radix_t state;
  radix_t next;

  assign state = '{lt: in_lt, eq: in_eq, count: in_count};
  assign next  = radix_step(state, key_bits(in_metrics, BIT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_metrics <= in_metrics;
      out_tag <= in_tag;
      out_lt <= next.lt;
      out_eq <= next.eq;
      out_count <= next.count;
    end
  end

`ifndef SYNTHESIS
  a_count_below_list :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_count < TALLY_W'(LIST_LEN))
  else $error("drn_ldpc_radix: %0d keys below the threshold", out_count);
`endif

endmodule
