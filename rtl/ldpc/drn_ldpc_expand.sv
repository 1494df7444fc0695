module drn_ldpc_expand
  import drn_pkg::*;
  import drn_ldpc_pkg::*;
(
    input  logic                  clk,
    input  logic                  load,
    input  logic                  clear,
    input  list_t                 list,
    input  logic   [OFFSET_W-1:0] offset,
    output dense_t                out_dense
);

  always_ff @(posedge clk) begin
    if (load) begin
      out_dense <= clear ? '0 : expand(list, offset);
    end
  end

endmodule
