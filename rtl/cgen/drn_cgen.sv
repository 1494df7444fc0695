module drn_cgen
  import drn_pkg::*;
#(
    parameter  int unsigned SLOTS = SLOTS_PER_ENGINE,
    localparam int unsigned SEL_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic      [ SEL_W-1:0] slot,
    input  logic                   load,
    input  drn_code_t              code,
    input  logic                   advance,
    output logic                   chip,
    output logic      [CHIP_W-1:0] index,
    output logic                   last
);

  // per-slot generator state
  typedef struct packed {
    logic [LFSR_W-1:0] lfsr1;
    logic [LFSR_W-1:0] lfsr2;
    logic [CHIP_W-1:0] count1;
    logic [CHIP_W-1:0] index;
  } state_t;

  // length and trunc1 are held as last index values to keep the decrement off the step path
  drn_code_t cfg[SLOTS];
  state_t state[SLOTS];
  logic [SLOTS-1:0] loaded;

  drn_code_t cur_cfg;
  state_t cur;
  logic wrap_code;

  // write-back stage, used with several slots
  state_t nxt_q;
  logic [SEL_W-1:0] slot_q;
  logic advance_q;
  logic forward;

  // a read of the slot written back this cycle takes the new state
  assign forward = SLOTS > 1 && advance_q && slot_q == slot;
  assign cur_cfg = cfg[slot];
  assign cur = forward ? nxt_q : state[slot];

  assign chip = loaded[slot] && ((^(cur.lfsr1 & cur_cfg.out1)) ^ (^(cur.lfsr2 & cur_cfg.out2)));
  assign index = cur.index;
  assign wrap_code = cur.index == cur_cfg.length;
  assign last = loaded[slot] && wrap_code;

  function automatic drn_code_t stored(drn_code_t setting);
    drn_code_t result;
    result = setting;
    result.length = setting.length - 1'b1;
    result.trunc1 = setting.trunc1 - 1'b1;
    return result;
  endfunction

  // fibonacci registers shift towards bit 0 and the feedback enters at the top stage
  function automatic logic [LFSR_W-1:0] shift(logic [LFSR_W-1:0] value, logic feedback,
                                              logic [LFSR_W-1:0] taps);
    // the register length is the position of the highest tap
    logic [LFSR_W-1:0] result;
    result = value >> 1;
    for (int unsigned bit_index = 0; bit_index < LFSR_W; bit_index++) begin
      if (taps[bit_index] && (taps >> bit_index) == LFSR_W'(1)) begin
        result[bit_index] = feedback;
      end
    end
    return result;
  endfunction

  // the output taps play no part in the next state
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic state_t next_state(state_t now, drn_code_t setting);
    state_t result;
    result = now;
    if (now.index == setting.length) begin
      result.lfsr1  = setting.init1;
      result.lfsr2  = setting.init2;
      result.count1 = '0;
      result.index  = '0;
    end else begin
      result.index = now.index + 1'b1;
      result.lfsr2 = shift(now.lfsr2, ^(now.lfsr2 & setting.taps2), setting.taps2);
      if (now.count1 == setting.trunc1) begin
        result.lfsr1  = setting.init1;
        result.count1 = '0;
      end else begin
        result.lfsr1  = shift(now.lfsr1, ^(now.lfsr1 & setting.taps1), setting.taps1);
        result.count1 = now.count1 + 1'b1;
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= '0;
    end else if (load) begin
      loaded[slot] <= 1'b1;
    end
  end

  // with several slots the write-back trails the read by one cycle, which splits
  // the slot multiplexer from the feedback logic
  if (SLOTS > 1) begin : g_pipelined
    drn_code_t cfg_q;
    state_t cur_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        advance_q <= 1'b0;
      end else begin
        advance_q <= advance && loaded[slot] && !load;
      end
    end

    always_ff @(posedge clk) begin
      slot_q <= slot;
      cfg_q  <= cur_cfg;
      cur_q  <= cur;
    end

    always_comb begin
      nxt_q = next_state(cur_q, cfg_q);
    end

    always_ff @(posedge clk) begin
      if (load) begin
        cfg[slot]   <= stored(code);
        state[slot] <= '{lfsr1: code.init1, lfsr2: code.init2, count1: '0, index: '0};
      end
      if (advance_q && !(load && slot == slot_q)) begin
        state[slot_q] <= nxt_q;
      end
    end
  end else begin : g_direct
    assign advance_q = 1'b0;
    assign slot_q = '0;
    assign nxt_q = '0;

    always_ff @(posedge clk) begin
      if (load) begin
        cfg[slot]   <= stored(code);
        state[slot] <= '{lfsr1: code.init1, lfsr2: code.init2, count1: '0, index: '0};
      end else if (advance && loaded[slot]) begin
        state[slot] <= next_state(cur, cur_cfg);
      end
    end
  end

`ifndef SYNTHESIS
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) slot < SEL_W'(SLOTS))
  else $error("drn_cgen: slot %0d out of range", slot);
  a_advance_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> loaded[slot])
  else $error("drn_cgen: advance of an unloaded slot");
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) loaded[slot] |-> index <= code_len(slot))
  else $error("drn_cgen: chip index past the code length");
`endif

  function automatic logic [CHIP_W-1:0] code_len(logic [SEL_W-1:0] which);
    return cfg[which].length;
  endfunction

endmodule
