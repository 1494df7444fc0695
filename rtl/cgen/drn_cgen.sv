module drn_cgen
  import drn_pkg::*;
#(
    parameter int unsigned SLOTS = SLOTS_PER_ENGINE,
    localparam int unsigned SEL_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [ SEL_W-1:0] slot,
    input  logic              load,
    input  drn_code_t         code,
    input  logic              advance,
    output logic              chip,
    output logic [CHIP_W-1:0] index,
    output logic              last
);

  // per-slot generator state
  typedef struct packed {
    logic [LFSR_W-1:0] lfsr1;
    logic [LFSR_W-1:0] lfsr2;
    logic [CHIP_W-1:0] count1;
    logic [CHIP_W-1:0] index;
  } state_t;

  drn_code_t cfg[SLOTS];
  state_t state[SLOTS];
  logic [SLOTS-1:0] loaded;

  drn_code_t cur_cfg;
  state_t cur;
  state_t nxt;
  logic feedback1;
  logic feedback2;
  logic wrap1;
  logic wrap_code;

  assign cur_cfg = cfg[slot];
  assign cur = state[slot];

  // Fibonacci registers shift towards bit 0; the new bit enters at the top stage
  assign feedback1 = ^(cur.lfsr1 & cur_cfg.taps1);
  assign feedback2 = ^(cur.lfsr2 & cur_cfg.taps2);
  assign chip = loaded[slot] && ((^(cur.lfsr1 & cur_cfg.out1)) ^ (^(cur.lfsr2 & cur_cfg.out2)));
  assign index = cur.index;
  assign wrap_code = cur.index == cur_cfg.length - 1'b1;
  assign wrap1 = cur.count1 == cur_cfg.trunc1 - 1'b1;
  assign last = loaded[slot] && wrap_code;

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

  always_comb begin
    nxt = cur;
    if (wrap_code) begin
      nxt.lfsr1  = cur_cfg.init1;
      nxt.lfsr2  = cur_cfg.init2;
      nxt.count1 = '0;
      nxt.index  = '0;
    end else begin
      nxt.index = cur.index + 1'b1;
      nxt.lfsr2 = shift(cur.lfsr2, feedback2, cur_cfg.taps2);
      if (wrap1) begin
        nxt.lfsr1  = cur_cfg.init1;
        nxt.count1 = '0;
      end else begin
        nxt.lfsr1  = shift(cur.lfsr1, feedback1, cur_cfg.taps1);
        nxt.count1 = cur.count1 + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= '0;
    end else if (load) begin
      loaded[slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cfg[slot] <= code;
      state[slot] <= '{lfsr1: code.init1, lfsr2: code.init2, count1: '0, index: '0};
    end else if (advance && loaded[slot]) begin
      state[slot] <= nxt;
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
  assert property (@(posedge clk) disable iff (!rst_n) loaded[slot] |-> index < code_len(slot))
  else $error("drn_cgen: chip index past the code length");
`endif

  function automatic logic [CHIP_W-1:0] code_len(logic [SEL_W-1:0] which);
    return cfg[which].length;
  endfunction

endmodule
