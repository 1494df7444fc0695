module drn_tb_common (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        flush,
    input  logic        push_valid,
    output logic        push_ready,
    input  logic [15:0] push_data,
    output logic        pop_valid,
    input  logic        pop_ready,
    output logic [15:0] pop_data,
    output logic [ 2:0] count,
    input  logic        skid_in_valid,
    output logic        skid_in_ready,
    input  logic [15:0] skid_in_data,
    output logic        skid_out_valid,
    input  logic        skid_out_ready,
    output logic [15:0] skid_out_data,
    input  logic [ 4:0] request,
    input  logic        advance,
    output logic [ 4:0] grant,
    output logic [ 2:0] grant_index,
    output logic        grant_valid,
    input  logic [15:0] mult_a,
    input  logic [11:0] mult_b,
    output logic [27:0] mult_p,
    input  logic        ram_en,
    input  logic        ram_we,
    input  logic [ 8:0] ram_addr,
    input  logic [19:0] ram_wdata,
    output logic [19:0] ram_rdata
);

  drn_fifo #(
      .T    (logic [15:0]),
      .DEPTH(5)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  drn_skid #(
      .T(logic [15:0])
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_data),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data (skid_out_data)
  );

  drn_rr_arb #(
      .N(5)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  drn_mult #(
      .A_W   (16),
      .B_W   (12),
      .SIGNED(1'b1)
  ) u_mult (
      .clk(clk),
      .a  (mult_a),
      .b  (mult_b),
      .p  (mult_p)
  );

  drn_ram_sp #(
      .T    (logic [19:0]),
      .DEPTH(300)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

endmodule
