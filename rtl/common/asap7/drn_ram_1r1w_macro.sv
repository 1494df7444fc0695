module drn_ram_1r1w_macro #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // register-file macros: 128 x 64 for deep arrays, 32 x 46 otherwise
  localparam bit DEEP = DEPTH > 32;
  localparam int unsigned MW = DEEP ? 64 : 46;
  localparam int unsigned MD = DEEP ? 128 : 32;
  localparam int unsigned MA = $clog2(MD);
  localparam int unsigned COLS = (WIDTH + MW - 1) / MW;
  localparam int unsigned ROWS = (DEPTH + MD - 1) / MD;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [COLS*MW-1:0] wide_wdata;
  logic [ROWS-1:0][COLS*MW-1:0] row_rdata;
  logic [ROW_W-1:0] wrow;
  logic [ROW_W-1:0] rrow;
  logic [ROW_W-1:0] rrow_q;

  assign wide_wdata = (COLS * MW)'(wdata);

  if (ROWS > 1) begin : g_rows
    assign wrow = ROW_W'(waddr >> MA);
    assign rrow = ROW_W'(raddr >> MA);
  end else begin : g_one_row
    assign wrow = '0;
    assign rrow = '0;
  end

  always_ff @(posedge clk) begin
    if (re) begin
      rrow_q <= rrow;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic wen;
      logic ren;
      assign wen = we && (wrow == ROW_W'(r));
      assign ren = re && (rrow == ROW_W'(r));
      if (DEEP) begin : g_deep
        fakeregfile_128x64 u_ram (
            .wclk     (clk),
            .wen_in   (wen),
            .waddr_in (MA'(waddr)),
            .wdata_in (wide_wdata[c*MW+:MW]),
            .wmask_in ({MW{1'b1}}),
            .rclk     (clk),
            .ren_in   (ren),
            .raddr_in (MA'(raddr)),
            .rdata_out(row_rdata[r][c*MW+:MW])
        );
      end else begin : g_shallow
        fakeregfile_32x46 u_ram (
            .wclk     (clk),
            .wen_in   (wen),
            .waddr_in (MA'(waddr)),
            .wdata_in (wide_wdata[c*MW+:MW]),
            .wmask_in ({MW{1'b1}}),
            .rclk     (clk),
            .ren_in   (ren),
            .raddr_in (MA'(raddr)),
            .rdata_out(row_rdata[r][c*MW+:MW])
        );
      end
    end
  end

  assign rdata = WIDTH'(row_rdata[rrow_q]);

endmodule
