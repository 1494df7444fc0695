module drn_host_ring
  import drn_host_pkg::*;
#(
    parameter type T = logic [127:0],
    parameter int unsigned TAG_W = 1,
    parameter int unsigned FIFO_DEPTH = 4,
    parameter bit DROP_ON_FULL = 1'b1,
    parameter bit EPOCH_CHECK = 1'b0,
    parameter int unsigned ENTRY_SHIFT = 7,
    parameter int unsigned ADDR_W = 40
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    output logic                          in_ready,
    input  T                              in_entry,
    // verilator lint_off UNUSEDSIGNAL
    // the tag is dropped when the ring has no epoch check
    input  logic             [ TAG_W-1:0] in_tag,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             [ TAG_W-1:0] current_tag,
    input  drn_ring_cfg_t                 cfg,
    output drn_ring_status_t              status,
    output logic                          issue_valid,
    input  logic                          issue_ready,
    output T                              issue_entry,
    output logic             [ADDR_W-1:0] issue_addr,
    input  logic                          resp_valid,
    input  logic                          resp_error
);

  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  logic alive;

  logic accept;
  logic push;
  logic fifo_drop;
  logic push_ready;
  logic head_valid;
  T head;
  logic [TAG_W-1:0] head_tag;
  logic pop;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  logic running;
  logic halted;
  logic draining;
  logic reset_pending;
  logic [RING_OUTSTANDING_W-1:0] outstanding;
  logic [RING_OUTSTANDING_W-1:0] outstanding_next;
  logic [RING_INDEX_W-1:0] issue_index;
  logic [RING_INDEX_W-1:0] write_index;
  logic [RING_INDEX_W-1:0] read_index;
  logic [RING_INDEX_W-1:0] ring_size;
  logic [RING_INDEX_W-1:0] used;
  logic full;
  logic go;
  logic open;

  logic stale;
  logic head_drop;
  logic drop_overrun;
  logic drop_off;
  logic drop_full;
  logic grant;

  logic resp_ok;
  logic resp_fail;
  logic bus_drop;
  logic reset_done;

  logic [ADDR_W-1:0] base;
  logic [RING_INDEX_W-1:0] slot_index;
  logic [ADDR_W-1:0] slot_offset;
  logic [ADDR_W-1:0] addr_q;
  logic addr_ok;

  typedef struct packed {
    logic accept;
    logic publish;
    logic fifo_drop;
    logic head_drop;
    logic bus_drop;
    logic full;
    logic off;
    logic overrun;
  } events_t;

  events_t counted;
  logic [1:0] drop_count;
  logic [RING_COUNTER_W-1:0] offered;
  logic [RING_COUNTER_W-1:0] published;
  logic [RING_COUNTER_W-1:0] dropped;
  logic [RING_COUNTER_W-1:0] dropped_full;
  logic [RING_COUNTER_W-1:0] dropped_off;
  logic [RING_COUNTER_W-1:0] dropped_fifo;
  logic [RING_COUNTER_W-1:0] dropped_bus;
  logic [RING_COUNTER_W-1:0] dropped_overrun;
  logic advance_event;
  logic halt_event;

  // no transfer while in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // entry fifo
  assign in_ready = alive && (DROP_ON_FULL || push_ready);
  assign accept = in_valid && in_ready;
  assign push = accept && push_ready;
  assign fifo_drop = accept && !push_ready;

  drn_fifo #(
      .T    (T),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(push),
      .push_ready(push_ready),
      .push_data (in_entry),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (head),
      .count     (fifo_count)
  );

  // epoch tags ride in a fifo of their own, kept in step with the entries
  if (EPOCH_CHECK) begin : g_tag
    logic tag_push_ready;
    logic tag_valid;
    logic [FIFO_COUNT_W-1:0] tag_count;

    drn_fifo #(
        .T    (logic [TAG_W-1:0]),
        .DEPTH(FIFO_DEPTH)
    ) u_tag_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (1'b0),
        .push_valid(push),
        .push_ready(tag_push_ready),
        .push_data (in_tag),
        .pop_valid (tag_valid),
        .pop_ready (pop),
        .pop_data  (head_tag),
        .count     (tag_count)
    );

`ifndef SYNTHESIS
    a_tag_in_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_count == fifo_count && tag_valid == head_valid && tag_push_ready == push_ready)
    else $error("drn_host_ring: tag fifo out of step");
`endif
  end else begin : g_no_tag
    assign head_tag = current_tag;
  end

  // occupancy against the software read index
  assign ring_size = RING_INDEX_W'(1) << cfg.size_log2;
  assign used = issue_index - read_index;
  assign full = used >= ring_size;
  assign go = cfg.enable && !halted && !reset_pending;
  assign open = running && go;

  // issue or drop the fifo head
  assign stale = EPOCH_CHECK && (head_tag != current_tag);
  assign head_drop = head_valid && (stale || !open || full);
  assign drop_overrun = head_drop && stale;
  assign drop_off = head_drop && !stale && !open;
  assign drop_full = head_drop && !stale && open && full;

  assign issue_valid = head_valid && !stale && open && !full && addr_ok;
  assign issue_entry = head;
  assign issue_addr = addr_q;
  assign grant = issue_valid && issue_ready;
  assign pop = head_drop || grant;

  // responses, in issue order
  assign resp_ok = resp_valid && !resp_error && !draining;
  assign resp_fail = resp_valid && resp_error && !draining;
  assign bus_drop = resp_valid && (resp_error || draining);
  assign reset_done = reset_pending && (outstanding == '0);

  assign outstanding_next = outstanding + RING_OUTSTANDING_W'(grant) - RING_OUTSTANDING_W'(resp_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      draining <= 1'b0;
      running <= 1'b0;
      halted <= 1'b0;
      reset_pending <= 1'b0;
      issue_index <= '0;
      write_index <= '0;
      read_index <= '0;
    end else begin
      outstanding <= outstanding_next;
      draining <= (draining || resp_fail) && (outstanding_next != '0);

      // a stop takes effect at once, a start waits for the last response
      running <= go && (running || (outstanding == '0 && !draining));

      if (resp_fail) begin
        halted <= 1'b1;
      end else if (cfg.resume_request || reset_done) begin
        halted <= 1'b0;
      end

      if (cfg.reset_request) begin
        reset_pending <= 1'b1;
      end else if (reset_done) begin
        reset_pending <= 1'b0;
      end

      if (reset_done) begin
        issue_index <= '0;
      end else if (resp_fail) begin
        issue_index <= write_index;
      end else if (grant) begin
        issue_index <= issue_index + 1'b1;
      end

      if (reset_done) begin
        write_index <= '0;
      end else if (resp_ok) begin
        write_index <= write_index + 1'b1;
      end

      if (reset_done) begin
        read_index <= '0;
      end else if (cfg.read_write) begin
        read_index <= cfg.read_value;
      end
    end
  end

  // entry address, one cycle behind the issue index
  assign base = cfg.base[ADDR_W-1:0] & ~ADDR_W'((1 << ENTRY_SHIFT) - 1);
  assign slot_index = issue_index & (ring_size - 1'b1);
  assign slot_offset = ADDR_W'(slot_index) << ENTRY_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q  <= '0;
      addr_ok <= 1'b0;
    end else begin
      addr_q  <= base + slot_offset;
      addr_ok <= !(grant || resp_fail || reset_done);
    end
  end

  // counters add last cycle's events, to keep the occupancy compare out of the adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted <= '0;
    end else begin
      counted <= '{
          accept: accept,
          publish: resp_ok,
          fifo_drop: fifo_drop,
          head_drop: head_drop,
          bus_drop: bus_drop,
          full: drop_full,
          off: drop_off,
          overrun: drop_overrun
      };
    end
  end

  assign drop_count = 2'(counted.fifo_drop) + 2'(counted.head_drop) + 2'(counted.bus_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered <= '0;
      published <= '0;
      dropped <= '0;
      dropped_full <= '0;
      dropped_off <= '0;
      dropped_fifo <= '0;
      dropped_bus <= '0;
      dropped_overrun <= '0;
      advance_event <= 1'b0;
      halt_event <= 1'b0;
    end else begin
      offered <= offered + RING_COUNTER_W'(counted.accept);
      published <= published + RING_COUNTER_W'(counted.publish);
      dropped <= dropped + RING_COUNTER_W'(drop_count);
      dropped_full <= dropped_full + RING_COUNTER_W'(counted.full);
      dropped_off <= dropped_off + RING_COUNTER_W'(counted.off);
      dropped_fifo <= dropped_fifo + RING_COUNTER_W'(counted.fifo_drop);
      dropped_bus <= dropped_bus + RING_COUNTER_W'(counted.bus_drop);
      dropped_overrun <= dropped_overrun + RING_COUNTER_W'(counted.overrun);
      advance_event <= resp_ok && ((write_index + 1'b1 - read_index) >= cfg.watermark);
      halt_event <= resp_fail;
    end
  end

  assign status.offered = offered;
  assign status.published = published;
  assign status.dropped = dropped;
  assign status.drop_full = dropped_full;
  assign status.drop_off = dropped_off;
  assign status.drop_fifo = dropped_fifo;
  assign status.drop_bus = dropped_bus;
  assign status.drop_overrun = dropped_overrun;
  assign status.advance_event = advance_event;
  assign status.halt_event = halt_event;
  assign status.running = running;
  assign status.halted = halted;
  assign status.idle = outstanding == '0;
  assign status.reset_pending = reset_pending;
  assign status.draining = draining;
  assign status.full = full;
  assign status.outstanding = outstanding;
  assign status.queued = RING_QUEUED_W'(fifo_count);
  assign status.issue_index = issue_index;
  assign status.write_index = write_index;
  assign status.read_index = read_index;

`ifndef SYNTHESIS
  logic [RING_COUNTER_W-1:0] in_ring;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ring <= '0;
    end else begin
      in_ring <= RING_COUNTER_W'(fifo_count) + RING_COUNTER_W'(outstanding);
    end
  end

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("drn_host_ring: ready during reset");
  a_issue_stable :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && !issue_ready |=> $stable(
      issue_entry
  ))
  else $error("drn_host_ring: head changed under a pending issue");
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= RING_OUTSTANDING_W'(MAX_OUTSTANDING))
  else $error("drn_host_ring: more than %0d bursts outstanding", MAX_OUTSTANDING);
  a_no_stray_response :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> outstanding != '0)
  else $error("drn_host_ring: response with nothing outstanding");
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !draining |-> issue_index - write_index == RING_INDEX_W'(outstanding))
  else $error("drn_host_ring: issue and write indices disagree with the outstanding count");
  a_rewound :
  assert property (@(posedge clk) disable iff (!rst_n) draining |-> issue_index == write_index)
  else $error("drn_host_ring: issue index not returned to the write index");
  a_write_step :
  assert property (@(posedge clk) disable iff (!rst_n) !resp_ok && !reset_done |=> $stable(
      write_index
  ))
  else $error("drn_host_ring: write index moved without an OKAY");
  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> issue_addr[ENTRY_SHIFT-1:0] == '0)
  else $error("drn_host_ring: entry address not aligned to the entry size");
  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> used < ring_size)
  else $error("drn_host_ring: issue into a full ring");
  a_every_entry_counted :
  assert property (@(posedge clk) disable iff (!rst_n) offered == published + dropped + in_ring)
  else $error("drn_host_ring: entries lost or duplicated");
  a_drop_reasons :
  assert property (@(posedge clk) disable iff (!rst_n)
      dropped == dropped_full + dropped_off + dropped_fifo + dropped_bus + dropped_overrun)
  else $error("drn_host_ring: drop counters disagree");
`endif

endmodule
