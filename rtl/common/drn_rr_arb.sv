module drn_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] request,
    input  logic             advance,
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_index,
    output logic             grant_valid
);

  logic [IDX_W-1:0] last;

  always_comb begin
    grant       = '0;
    grant_index = '0;
    grant_valid = 1'b0;
    for (int unsigned step = 1; step <= N; step++) begin
      automatic logic [IDX_W-1:0] candidate = IDX_W'((int'(last) + step) % N);
      if (!grant_valid && request[candidate]) begin
        grant_valid      = 1'b1;
        grant_index      = candidate;
        grant[candidate] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last <= IDX_W'(N - 1);
    end else if (advance && grant_valid) begin
      last <= grant_index;
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("drn_rr_arb: grant not one-hot");
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("drn_rr_arb: grant without request");
`endif

endmodule
