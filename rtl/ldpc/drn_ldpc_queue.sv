module drn_ldpc_queue #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 80,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               push,
    input  T                   push_data,
    output logic               full,
    input  logic               pop,
    output logic               pop_valid,
    output T                   pop_data,
    output logic [COUNT_W-1:0] count
);

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic do_push;
  logic do_pop;

  assign full = count == COUNT_W'(DEPTH);
  assign do_push = push && !full && !flush;
  assign do_pop = pop && count != '0 && !flush;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      count     <= '0;
      pop_valid <= 1'b0;
    end else if (flush) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      count     <= '0;
      pop_valid <= 1'b0;
    end else begin
      pop_valid <= do_pop;
      if (do_push) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (do_pop) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      count <= count + COUNT_W'(do_push) - COUNT_W'(do_pop);
    end
  end

  // the popped entry arrives one cycle after pop
  drn_ram_1r1w #(
      .T    (T),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (do_push),
      .waddr(wr_ptr),
      .wdata(push_data),
      .re   (do_pop),
      .raddr(rd_ptr),
      .rdata(pop_data)
  );

`ifndef SYNTHESIS
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("drn_ldpc_queue: pop while empty");
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("drn_ldpc_queue: count out of range");
  a_pop_delivers :
  assert property (@(posedge clk) disable iff (!rst_n) do_pop |=> pop_valid)
  else $error("drn_ldpc_queue: popped job not delivered in the next cycle");
`endif

endmodule
