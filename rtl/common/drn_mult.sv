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

  // one partial product row per bit of b, plus the baugh-wooley constant
  localparam int unsigned ROWS = B_W + (SIGNED ? 1 : 0);

  function automatic int unsigned rows_after(int unsigned level);
    int unsigned rows;
    rows = ROWS;
    for (int unsigned l = 0; l < level; l++) begin
      rows = rows - rows / 3;
    end
    return rows;
  endfunction

  function automatic int unsigned count_levels();
    int unsigned levels;
    levels = 0;
    for (int unsigned rows = ROWS; rows > 2; rows = rows - rows / 3) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = count_levels();
  localparam logic [P_W-1:0] BW_CONSTANT =
      (P_W'(1) << (P_W - 1)) + (P_W'(1) << (A_W - 1)) + (P_W'(1) << (B_W - 1));

  logic [ROWS-1:0][P_W-1:0] products;
  logic [1:0][P_W-1:0] pair;
  logic [P_W-1:0] sum_q;
  logic [P_W-1:0] carry_q;

  // partial products, baugh-wooley inverts the sign column and the sign row
  for (genvar i = 0; i < B_W; i++) begin : g_row
    localparam logic [A_W-1:0] SIGN_BIT = A_W'(1) << (A_W - 1);
    localparam logic [A_W-1:0] INVERT = !SIGNED ? '0 : (i == B_W - 1) ? ~SIGN_BIT : SIGN_BIT;
    logic [A_W-1:0] row;

    assign row = (a & {A_W{b[i]}}) ^ INVERT;
    assign products[i] = P_W'(row) << i;
  end

  if (SIGNED) begin : g_constant
    assign products[B_W] = BW_CONSTANT;
  end

  // carry-save reduction to two rows
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN_ROWS = rows_after(l);
    localparam int unsigned GROUPS = IN_ROWS / 3;
    localparam int unsigned OUT_ROWS = rows_after(l + 1);
    logic [ IN_ROWS-1:0][P_W-1:0] in_rows;
    logic [OUT_ROWS-1:0][P_W-1:0] out_rows;

    if (l == 0) begin : g_first
      assign in_rows = products;
    end else begin : g_next
      assign in_rows = g_level[l-1].out_rows;
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_adder
      logic [P_W-1:0] x;
      logic [P_W-1:0] y;
      logic [P_W-1:0] z;

      assign x = in_rows[3*g];
      assign y = in_rows[3*g+1];
      assign z = in_rows[3*g+2];
      assign out_rows[2*g] = x ^ y ^ z;
      assign out_rows[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 3 * GROUPS; r < IN_ROWS; r++) begin : g_pass
      assign out_rows[r-GROUPS] = in_rows[r];
    end
  end

  if (ROWS == 1) begin : g_single
    assign pair = {P_W'(0), products[0]};
  end else if (LEVELS == 0) begin : g_short
    assign pair = products;
  end else begin : g_tree
    assign pair = g_level[LEVELS-1].out_rows;
  end

  // the first stage ends at the carry-save pair, the final add is the second
  always_ff @(posedge clk) begin
    sum_q   <= pair[0];
    carry_q <= pair[1];
    p       <= sum_q + carry_q;
  end

endmodule
