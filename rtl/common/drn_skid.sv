module drn_skid #(
    parameter type T = logic [31:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  T     hold_data;
  logic hold_valid;
  logic out_stall;

  // in_ready comes straight from a flop, so no combinational path crosses the buffer
  assign in_ready  = !hold_valid;
  assign out_stall = out_valid && !out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      hold_valid <= 1'b0;
    end else if (hold_valid) begin
      if (out_ready) begin
        hold_valid <= 1'b0;
      end
    end else if (out_stall) begin
      hold_valid <= in_valid;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_valid) begin
      if (out_ready) begin
        out_data <= hold_data;
      end
    end else if (out_stall) begin
      if (in_valid) begin
        hold_data <= in_data;
      end
    end else if (in_valid) begin
      out_data <= in_data;
    end
  end

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> out_valid && $stable(out_data))
  else $error("drn_skid: output changed while stalled");
  a_hold_implies_valid :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> out_valid)
  else $error("drn_skid: hold register full with output empty");
`endif

endmodule
