module drn_ldpc_combine
  import drn_pkg::*;
  import drn_ldpc_pkg::*;
(
    input  logic   clk,
    input  logic   accumulate,
    input  logic   load,
    input  logic   first,
    input  entry_t entry,
    input  dense_t other,
    output dense_t out_dense
);

  dense_t acc;
  dense_t shifted;
  dense_t result;

  assign shifted = xor_permute(other, entry.symbol);

  always_comb begin
    for (int unsigned s = 0; s < GF_SIZE; s++) begin
      metric_t candidate;
      candidate = sat_add(entry.metric, shifted[s]);
      result[s] = (first || candidate < acc[s]) ? candidate : acc[s];
    end
  end

  // the entry that closes a slot goes to the output register at load as well
  always_ff @(posedge clk) begin
    if (accumulate) begin
      acc <= result;
    end
    if (load) begin
      out_dense <= result;
    end
  end

endmodule
