module drn_ram_sp #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  T                  wdata,
    output T                  rdata
);

`ifdef DRN_ASAP7
  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = WIDTH * DEPTH > FLOP_LIMIT;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    drn_ram_sp_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flops
    T mem[DEPTH]  /* verilator public_flat_rw */;
    T rdata_q;

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata_q <= mem[addr];
        end
      end
    end

    assign rdata = rdata_q;
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
  else $error("drn_ram_sp: address %0d out of range", addr);
`endif

endmodule
