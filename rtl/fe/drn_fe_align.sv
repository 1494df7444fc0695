module drn_fe_align
  import drn_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    input  logic [3:0] in_i,
    input  logic [3:0] in_q,
    input  logic       master_strobe,
    output logic       strobe,
    output logic       aligned_valid,
    output logic [3:0] aligned_i,
    output logic [3:0] aligned_q,
    output logic       evt_early,
    output logic       evt_stale,
    output logic       evt_underrun
);

  localparam int unsigned AGE_W = $clog2(SAMPLE_PERIOD + 1);

  logic in_valid_q;
  logic [3:0] in_i_q;
  logic [3:0] in_q_q;
  logic [AGE_W-1:0] gap;
  logic spacing_ok;

  logic win_open;
  logic [AGE_W-1:0] win_age;
  logic in_window;
  logic pop;
  logic held;
  logic [3:0] held_i;
  logic [3:0] held_q;

  // port register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_i_q <= '0;
      in_q_q <= '0;
    end else begin
      in_valid_q <= in_valid;
      in_i_q <= in_i;
      in_q_q <= in_q;
    end
  end

  // strobe spacing
  assign spacing_ok = gap >= AGE_W'(SAMPLE_PERIOD);
  assign strobe = in_valid_q && spacing_ok;
  assign evt_early = in_valid_q && !spacing_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap <= AGE_W'(SAMPLE_PERIOD);
    end else if (strobe) begin
      gap <= AGE_W'(1);
    end else if (!spacing_ok) begin
      gap <= gap + 1'b1;
    end
  end

  // the window of a master strobe covers that cycle and the nine after it, and only a strobe
  // inside it is paired with the tick, so the reset phase cannot shift the pairing
  assign in_window = master_strobe || (win_open && win_age < AGE_W'(SAMPLE_PERIOD));
  assign pop = win_open && win_age == AGE_W'(SAMPLE_PERIOD);
  assign evt_stale = strobe && !in_window;
  assign evt_underrun = pop && !held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_open <= 1'b0;
      win_age  <= '0;
    end else if (master_strobe) begin
      win_open <= 1'b1;
      win_age  <= AGE_W'(1);
    end else if (pop) begin
      win_open <= 1'b0;
    end else if (win_open) begin
      win_age <= win_age + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else if (strobe && in_window) begin
      held <= 1'b1;
    end else if (pop) begin
      held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (strobe && in_window) begin
      held_i <= in_i_q;
      held_q <= in_q_q;
    end
  end

  // aligned sample, zero on underrun
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_valid <= 1'b0;
      aligned_i <= '0;
      aligned_q <= '0;
    end else begin
      aligned_valid <= pop;
      if (pop) begin
        aligned_i <= held ? held_i : '0;
        aligned_q <= held ? held_q : '0;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_master_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      master_strobe |-> !(win_open && win_age < AGE_W'(SAMPLE_PERIOD)))
  else $error("drn_fe_align: master strobe inside an open window");
  a_one_per_window :
  assert property (@(posedge clk) disable iff (!rst_n) strobe && in_window && !pop |-> !held)
  else $error("drn_fe_align: two strobes in one window");
  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pop |=> !pop [* SAMPLE_PERIOD - 1])
  else $error("drn_fe_align: pops closer than a sample period");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
