module drn_fifo #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 4,
    parameter bit REG_HEAD = 1'b0,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               push_valid,
    output logic               push_ready,
    input  T                   push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output T                   pop_data,
    output logic [COUNT_W-1:0] count
);

  T mem[DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic push;
  logic pop;

  assign push_ready = count < COUNT_W'(DEPTH);
  assign pop_valid = count != '0;
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else if (flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (pop) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // head
  if (REG_HEAD) begin : g_reg_head
    T head;
    logic [PTR_W-1:0] head_ptr;

    // the head has its own register, so a read leaves no multiplexer on the
    // output, and it takes the word that rd_ptr will point at or the word written there
    assign head_ptr = pop ? next_ptr(rd_ptr) : rd_ptr;

    always_ff @(posedge clk) begin
      if (push && !flush && wr_ptr == head_ptr) begin
        head <= push_data;
      end else begin
        head <= mem[head_ptr];
      end
    end

    assign pop_data = head;
  end else begin : g_mux_head
    assign pop_data = mem[rd_ptr];
  end

  // storage needs no reset, because only words written since reset are read
  always_ff @(posedge clk) begin
    if (push && !flush) begin
      mem[wr_ptr] <= push_data;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |-> !push)
  else $error("drn_fifo: push while full");
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("drn_fifo: pop while empty");
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("drn_fifo: count out of range");
  a_pop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready && !flush |=> pop_valid && $stable(
      pop_data
  ))
  else $error("drn_fifo: head changed while stalled");
`endif

endmodule
