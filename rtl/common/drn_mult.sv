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

  logic [P_W-1:0] tree[LEVELS+1][ROWS]  /* verilator split_var */;
  logic [P_W-1:0] sum_q;
  logic [P_W-1:0] carry_q;

  // partial products
  for (genvar i = 0; i < B_W; i++) begin : g_row
    logic [A_W-1:0] row;

    for (genvar j = 0; j < A_W; j++) begin : g_bit
      if (SIGNED && ((j == A_W - 1) != (i == B_W - 1))) begin : g_inverted
        assign row[j] = ~(a[j] & b[i]);
      end else begin : g_plain
        assign row[j] = a[j] & b[i];
      end
    end

    assign tree[0][i] = P_W'(row) << i;
  end

  if (SIGNED) begin : g_constant
    assign tree[0][B_W] = BW_CONSTANT;
  end

  // carry-save reduction to two rows
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN_ROWS = rows_after(l);
    localparam int unsigned GROUPS = IN_ROWS / 3;
    localparam int unsigned OUT_ROWS = rows_after(l + 1);

    for (genvar g = 0; g < GROUPS; g++) begin : g_adder
      logic [P_W-1:0] x;
      logic [P_W-1:0] y;
      logic [P_W-1:0] z;

      assign x = tree[l][3*g];
      assign y = tree[l][3*g+1];
      assign z = tree[l][3*g+2];
      assign tree[l+1][2*g] = x ^ y ^ z;
      assign tree[l+1][2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 3 * GROUPS; r < IN_ROWS; r++) begin : g_pass
      assign tree[l+1][r-GROUPS] = tree[l][r];
    end

    for (genvar r = OUT_ROWS; r < ROWS; r++) begin : g_unused
      assign tree[l+1][r] = '0;
    end
  end

  // the first stage ends at the carry-save pair, the final add is the second
  if (ROWS > 1) begin : g_pair
    always_ff @(posedge clk) begin
      sum_q   <= tree[LEVELS][0];
      carry_q <= tree[LEVELS][1];
    end
  end else begin : g_single
    always_ff @(posedge clk) begin
      sum_q   <= tree[LEVELS][0];
      carry_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    p <= sum_q + carry_q;
  end

endmodule
