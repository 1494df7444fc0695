module drn_ram_1r1w #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 64,
    // map to a register-file macro whatever the size
    parameter bit MACRO = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  T                  wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output T                  rdata
);

  // a forced macro is the shallow register file
  if (MACRO && DEPTH > 32) begin : g_macro_depth
    $error("drn_ram_1r1w: MACRO set on an array deeper than 32 words");
  end

`ifdef DRN_ASAP7
  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = MACRO || WIDTH * DEPTH > FLOP_LIMIT;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    drn_ram_1r1w_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
  end else begin : g_flops
    T mem[DEPTH]  /* verilator public_flat_rw */;
    T rdata_q;

    // a read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata_q <= mem[raddr];
      end
    end

    assign rdata = rdata_q;
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH)
  else $error("drn_ram_1r1w: write address %0d out of range", waddr);
  a_raddr_range :
  assert property (@(posedge clk) re |-> 32'(raddr) < DEPTH)
  else $error("drn_ram_1r1w: read address %0d out of range", raddr);
`endif

endmodule
