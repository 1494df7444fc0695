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

  logic [N-1:0] above_last;
  logic [N-1:0] masked;
  logic [N-1:0] masked_first;
  logic [N-1:0] request_first;

  // masked and unmasked priority, lowest index first
  assign masked        = request & above_last;
  assign masked_first  = masked & (~masked + N'(1));
  assign request_first = request & (~request + N'(1));

  assign grant         = (masked != '0) ? masked_first : request_first;
  assign grant_valid   = request != '0;

  always_comb begin
    grant_index = '0;
    for (int unsigned k = 0; k < N; k++) begin
      if (grant[k]) begin
        grant_index = grant_index | IDX_W'(k);
      end
    end
  end

  // requests above the last grant go first, and reset acts as a grant of N - 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_last <= '0;
    end else if (advance && grant_valid) begin
      above_last <= ~(grant | (grant - N'(1)));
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
