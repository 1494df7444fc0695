module drn_mult #(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 16,
    parameter bit SIGNED = 1'b1,
    localparam int unsigned P_W = A_W + B_W
) (
    input  logic           clk,
    input  logic [A_W-1:0] a,
    input  logic [B_W-1:0] b,
    output logic [P_W-1:0] p
);

  // two register stages so retiming can split the array
  logic [A_W-1:0] a_q;
  logic [B_W-1:0] b_q;
  logic [P_W-1:0] product;

  if (SIGNED) begin : g_signed
    assign product = P_W'($signed(a_q) * $signed(b_q));
  end else begin : g_unsigned
    assign product = P_W'(a_q * b_q);
  end

  always_ff @(posedge clk) begin
    a_q <= a;
    b_q <= b;
    p   <= product;
  end

endmodule
