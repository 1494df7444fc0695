module drn_ram_sp_macro #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // macro catalogue: words, bits
  localparam int unsigned NUM_KINDS = 8;
  localparam int unsigned KIND_WORDS[NUM_KINDS] = '{256, 64, 2048, 256, 256, 256, 512, 128};
  localparam int unsigned KIND_BITS[NUM_KINDS] = '{256, 256, 39, 128, 64, 32, 8, 64};

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // smallest tiled bit count among the kinds that tile the array in at most
  // MAX_TILES macros, then fewest macros, because above that count the address and
  // write data fan out to too many macro pins for one cycle and a larger kind
  // that wastes bits is taken instead
  localparam int unsigned MAX_TILES = 24;

  function automatic int unsigned tile_count(int unsigned k);
    return ceil_div(WIDTH, KIND_BITS[k]) * ceil_div(DEPTH, KIND_WORDS[k]);
  endfunction

  function automatic bit any_within_limit();
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      if (tile_count(k) <= MAX_TILES) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned pick_kind();
    int unsigned best = 0;
    longint unsigned best_bits = '1;
    int unsigned best_count = '1;
    bit limited = any_within_limit();
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      int unsigned count = tile_count(k);
      longint unsigned bits = longint'(count) * KIND_WORDS[k] * KIND_BITS[k];
      if (limited && count > MAX_TILES) begin
        continue;
      end
      if (bits < best_bits || (bits == best_bits && count < best_count)) begin
        best = k;
        best_bits = bits;
        best_count = count;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = pick_kind();
  localparam int unsigned MW = KIND_BITS[KIND];
  localparam int unsigned MD = KIND_WORDS[KIND];
  localparam int unsigned MA = $clog2(MD);
  localparam int unsigned COLS = ceil_div(WIDTH, MW);
  localparam int unsigned ROWS = ceil_div(DEPTH, MD);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [COLS*MW-1:0] wide_wdata;
  logic [ROWS-1:0][COLS*MW-1:0] row_rdata;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] row_q;
  logic [MA-1:0] local_addr;

  assign wide_wdata = (COLS * MW)'(wdata);
  assign local_addr = MA'(addr);

  if (ROWS > 1) begin : g_rows
    assign row = ROW_W'(addr >> MA);
  end else begin : g_one_row
    assign row = '0;
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      row_q <= row;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic ce;
      assign ce = en && (row == ROW_W'(r));
      if (KIND == 0) begin : g_k0
        fakeram7_256x256 u_ram (
            .clk   (clk),
            .ce_in (ce),
            .we_in (we),
            .addr_in(local_addr),
            .wd_in (wide_wdata[c*MW+:MW]),
            .rd_out(row_rdata[r][c*MW+:MW])
        );
      end else if (KIND == 1) begin : g_k1
        fakeram7_64x256 u_ram (
            .clk   (clk),
            .ce_in (ce),
            .we_in (we),
            .addr_in(local_addr),
            .wd_in (wide_wdata[c*MW+:MW]),
            .rd_out(row_rdata[r][c*MW+:MW])
        );
      end else if (KIND == 2) begin : g_k2
        fakeram7_2048x39 u_ram (
            .clk   (clk),
            .ce_in (ce),
            .we_in (we),
            .addr_in(local_addr),
            .wd_in (wide_wdata[c*MW+:MW]),
            .rd_out(row_rdata[r][c*MW+:MW])
        );
      end else if (KIND == 3) begin : g_k3
        fakeram_256x128 u_ram (
            .clk   (clk),
            .ce_in (ce),
            .we_in (we),
            .addr_in(local_addr),
            .wd_in (wide_wdata[c*MW+:MW]),
            .rd_out(row_rdata[r][c*MW+:MW])
        );
      end else if (KIND == 4) begin : g_k4
        fakeram_256x64 u_ram (
            .clk   (clk),
            .ce_in (ce),
            .we_in (we),
            .addr_in(local_addr),
            .wd_in (wide_wdata[c*MW+:MW]),
            .rd_out(row_rdata[r][c*MW+:MW])
        );
      end else if (KIND == 5) begin : g_k5
        fakeram7_256x32 u_ram (
            .clk   (clk),
            .ce_in (ce),
            .we_in (we),
            .addr_in(local_addr),
            .wd_in (wide_wdata[c*MW+:MW]),
            .rd_out(row_rdata[r][c*MW+:MW])
        );
      end else if (KIND == 6) begin : g_k6
        fakeram_512x8 u_ram (
            .clk   (clk),
            .ce_in (ce),
            .we_in (we),
            .addr_in(local_addr),
            .wd_in (wide_wdata[c*MW+:MW]),
            .rd_out(row_rdata[r][c*MW+:MW])
        );
      end else begin : g_k7
        fakeram7_128x64 u_ram (
            .clk   (clk),
            .ce_in (ce),
            .we_in (we),
            .addr_in(local_addr),
            .wd_in (wide_wdata[c*MW+:MW]),
            .rd_out(row_rdata[r][c*MW+:MW])
        );
      end
    end
  end

  assign rdata = WIDTH'(row_rdata[row_q]);

endmodule
