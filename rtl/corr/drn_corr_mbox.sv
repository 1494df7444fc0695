module drn_corr_mbox
  import drn_pkg::*;
  import drn_corr_pkg::*;
#(
    localparam int unsigned SLOTS = SLOTS_PER_ENGINE
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       write,
    input  logic          [SLOT_W-1:0] write_slot,
    input  drn_mbox_t                  write_data,
    output logic          [ SLOTS-1:0] empty,
    input  logic                       visit,
    input  logic          [SLOT_W-1:0] visit_slot,
    output logic                       read,
    output drn_mbox_t                  read_data,
    input  logic                       ack_push,
    input  drn_corr_ack_t              ack_push_data,
    output logic                       ack_valid,
    input  logic                       ack_pop,
    output drn_mbox_ack_t              ack
);

  localparam logic [$clog2(SLOTS+1)-1:0] COUNT_SLOTS = ($clog2(SLOTS + 1))'(SLOTS);

  drn_mbox_t mem[SLOTS];
  drn_mbox_state_e [SLOTS-1:0] state;
  drn_mbox_state_e [SLOTS-1:0] state_next;
  drn_corr_ack_t ack_head;
  logic ack_push_ready;
  logic [$clog2(SLOTS+1)-1:0] ack_count;

  assign read = visit && state[visit_slot] == MBOX_FULL;
  assign read_data = mem[visit_slot];

  // an entry stays busy until its acknowledge leaves, so one slot never has two in the queue
  always_comb begin
    state_next = state;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (write && write_slot == SLOT_W'(slot)) begin
        state_next[slot] = MBOX_FULL;
      end else if (read && visit_slot == SLOT_W'(slot)) begin
        state_next[slot] = MBOX_ACKING;
      end else if (ack_pop && ack_head.slot == SLOT_W'(slot)) begin
        state_next[slot] = MBOX_EMPTY;
      end
    end
  end

  // the empty flags leave the unit, so each is a flop of its own, low until the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= {SLOTS{MBOX_EMPTY}};
      empty <= '0;
    end else begin
      state <= state_next;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        empty[slot] <= state_next[slot] == MBOX_EMPTY;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      mem[write_slot] <= write_data;
    end
  end

  drn_fifo #(
      .T    (drn_corr_ack_t),
      .DEPTH(SLOTS)
  ) u_ack_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(ack_push),
      .push_ready(ack_push_ready),
      .push_data (ack_push_data),
      .pop_valid (ack_valid),
      .pop_ready (ack_pop),
      .pop_data  (ack_head),
      .count     (ack_count)
  );

  assign ack = ack_head.ack;

`ifndef SYNTHESIS
  a_single_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      write |-> write_slot < SLOT_W'(SLOTS) && empty[write_slot] && state[write_slot] == MBOX_EMPTY)
  else $error("drn_corr_mbox: mailbox written while occupied");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_empty_check
    a_empty_flag :
    assert property (@(posedge clk) disable iff (!rst_n) empty[slot] |-> state[slot] == MBOX_EMPTY)
    else $error("drn_corr_mbox: empty flag of slot %0d set on an occupied mailbox", slot);
  end

  a_visit_range :
  assert property (@(posedge clk) disable iff (!rst_n) visit |-> visit_slot < SLOT_W'(SLOTS))
  else $error("drn_corr_mbox: visit of slot %0d out of range", visit_slot);

  a_ack_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_push |-> state[ack_push_data.slot] == MBOX_ACKING)
  else $error("drn_corr_mbox: acknowledge of an entry that was not read");

  a_ack_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_push |-> ack_push_ready && ack_count < COUNT_SLOTS)
  else $error("drn_corr_mbox: acknowledge queue overflow");

  a_ack_pop_acking :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_pop |-> ack_valid && state[ack_head.slot] == MBOX_ACKING)
  else $error("drn_corr_mbox: acknowledge without a read entry");
`endif

endmodule
