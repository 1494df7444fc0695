module drn_host_ring_formal
  import drn_pkg::*;
  import drn_host_pkg::*;
#(
    parameter int unsigned SEQ_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic msg_valid,
    input logic meas_valid,
    input logic [1:0] meas_tag,
    input logic [NUM_RINGS-1:0] enable,
    input logic [NUM_RINGS-1:0] reset_request,
    input logic [NUM_RINGS-1:0] resume_request,
    input logic [NUM_RINGS-1:0] read_write,
    input logic [RING_INDEX_W-1:0] read_value,
    input logic awready,
    input logic wready,
    input logic bvalid,
    input logic [1:0] bresp
);

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned FIFO_SLOTS = MSG_FIFO_DEPTH;
  localparam int unsigned QUEUE = 8;
  localparam int unsigned PTR_W = 3;
  localparam logic [ADDR_W-1:0] MSG_BASE = 12'h100;
  localparam logic [ADDR_W-1:0] MEAS_BASE = 12'h200;
  localparam int unsigned ENTRY_STEP = 2 + 1 + 2;
  localparam int unsigned ENTRY_BOUND = FIFO_SLOTS * ENTRY_STEP;

  typedef logic [2*AXI_DATA_W-1:0] msg_t;
  typedef logic [AXI_DATA_W-1:0] meas_t;

  drn_ring_cfg_t [NUM_RINGS-1:0] ring_cfg;
  drn_ring_status_t [NUM_RINGS-1:0] ring_status;
  logic msg_ready;
  logic meas_ready;
  msg_t msg_entry;
  meas_t meas_entry;
  logic [1:0] meas_epoch;

  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;

  // sequence numbers of offered entries, the top bit names the ring
  logic [NUM_RINGS-1:0][SEQ_W-1:0] next_seq;
  logic [NUM_RINGS-1:0][31:0] accepted;
  logic [NUM_RINGS-1:0][31:0] seen_published;

  // verilator lint_off PROCASSINIT
  // the solver starts from this value, every other register is reset
  logic init = 1'b1;
  // verilator lint_on PROCASSINIT

  assign msg_entry  = msg_t'({1'b0, next_seq[RING_MSG]});
  assign meas_entry = meas_t'({1'b1, next_seq[RING_MEAS]});

  always_comb begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      ring_cfg[r] = '{
          enable: enable[r],
          reset_request: reset_request[r],
          resume_request: resume_request[r],
          base: RING_BASE_W'((r == RING_MSG) ? MSG_BASE : MEAS_BASE),
          size_log2: RING_LOG2_W'(2),
          watermark: '0,
          read_write: read_write[r],
          read_value: read_value
      };
    end
  end

  drn_host_ring_writer #(
      .ADDR_W    (ADDR_W),
      .MSG_T     (msg_t),
      .MEAS_T    (meas_t),
      .MEAS_TAG_W(2),
      .MSG_SHIFT (4),
      .MEAS_SHIFT(3)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .msg_valid  (msg_valid),
      .msg_ready  (msg_ready),
      .msg_entry  (msg_entry),
      .meas_valid (meas_valid),
      .meas_ready (meas_ready),
      .meas_entry (meas_entry),
      .meas_tag   (meas_tag),
      .meas_epoch (meas_epoch),
      .ring_cfg   (ring_cfg),
      .ring_status(ring_status),
      .awid       (awid),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awsize     (awsize),
      .awburst    (awburst),
      .awlock     (awlock),
      .awcache    (awcache),
      .awprot     (awprot),
      .awvalid    (awvalid),
      .awready    (awready),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .wlast      (wlast),
      .wvalid     (wvalid),
      .wready     (wready),
      .bid        ('0),
      .bresp      (bresp),
      .bvalid     (bvalid),
      .bready     (bready)
  );

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

`ifdef FORMAL
  always_comb begin
    if (init) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end
`endif

  // software reads everything published, then moves the read index to W
`ifdef FORMAL
  always_comb begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      if (read_write[r]) begin
        assume (read_value == ring_status[r].write_index);
      end
    end
  end
`endif

  // epoch tracking as in drn_host
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_epoch <= '0;
    end else if (meas_valid && meas_ready) begin
      meas_epoch <= meas_tag;
    end
  end

  // offered entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq <= '0;
      accepted <= '0;
    end else begin
      if (msg_valid && msg_ready) begin
        next_seq[RING_MSG] <= next_seq[RING_MSG] + 1'b1;
        accepted[RING_MSG] <= accepted[RING_MSG] + 1'b1;
      end
      if (meas_valid && meas_ready) begin
        next_seq[RING_MEAS] <= next_seq[RING_MEAS] + 1'b1;
        accepted[RING_MEAS] <= accepted[RING_MEAS] + 1'b1;
      end
    end
  end

  // addresses and first beats, in burst order
  logic [QUEUE-1:0][ADDR_W-1:0] aw_queue;
  logic [QUEUE-1:0][SEQ_W:0] w_queue;
  logic [PTR_W-1:0] aw_head;
  logic [PTR_W-1:0] aw_tail;
  logic [PTR_W-1:0] w_head;
  logic [PTR_W-1:0] w_tail;
  logic [3:0] aw_pending;
  logic [3:0] w_pending;
  logic first_beat;
  logic b_take;
  logic b_ok;
  logic [ADDR_W-1:0] b_addr;
  logic [SEQ_W:0] b_data;
  logic b_ring;
  logic [1:0] b_slot;

  assign b_take = bvalid && bready;
  assign b_ok   = b_take && !bresp[1];
  assign b_addr = aw_queue[aw_head];
  assign b_data = w_queue[w_head];
  assign b_ring = b_data[SEQ_W];
  assign b_slot = (b_ring == RING_MSG[0]) ? b_addr[5:4] : b_addr[4:3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_head <= '0;
      aw_tail <= '0;
      w_head <= '0;
      w_tail <= '0;
      aw_pending <= '0;
      w_pending <= '0;
      first_beat <= 1'b1;
    end else begin
      if (awvalid && awready) begin
        aw_queue[aw_tail] <= awaddr;
        aw_tail <= aw_tail + 1'b1;
      end
      if (wvalid && wready && first_beat) begin
        w_queue[w_tail] <= wdata[SEQ_W:0];
      end
      if (wvalid && wready) begin
        first_beat <= wlast;
      end
      if (wvalid && wready && wlast) begin
        w_tail <= w_tail + 1'b1;
      end
      if (b_take) begin
        aw_head <= aw_head + 1'b1;
        w_head  <= w_head + 1'b1;
      end
      aw_pending <= aw_pending + 4'(awvalid && awready) - 4'(b_take);
      w_pending  <= w_pending + 4'(wvalid && wready && wlast) - 4'(b_take);
    end
  end

  // a response only for a burst whose address and last beat were taken
`ifdef FORMAL
  always_comb begin
    if (bvalid) begin
      assume (aw_pending != '0 && w_pending != '0);
    end
  end
`endif

  logic b_hold;
  logic [1:0] bresp_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_hold  <= 1'b0;
      bresp_q <= '0;
    end else begin
      b_hold  <= bvalid && !bready;
      bresp_q <= bresp;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (b_hold) begin
      assume (bvalid && bresp == bresp_q);
    end
  end
`endif

  logic settled;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  // publication seen at the response, checked one cycle later
  logic [NUM_RINGS-1:0][SEQ_W-1:0] last_published;
  logic [NUM_RINGS-1:0] any_published;
  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] write_index_prev;
  logic [NUM_RINGS-1:0][31:0] accepted_q;
  logic [NUM_RINGS-1:0][31:0] occupancy_q;
  logic check_q;
  logic ring_q;
  logic ok_q;
  logic [1:0] slot_q;
  logic [SEQ_W-1:0] seq_q;
  logic [RING_INDEX_W-1:0] write_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
      ring_q <= 1'b0;
      ok_q <= 1'b0;
      slot_q <= '0;
      seq_q <= '0;
      write_index_q <= '0;
      write_index_prev <= '0;
      accepted_q <= '0;
      occupancy_q <= '0;
    end else begin
      check_q <= b_take;
      ring_q <= b_ring;
      ok_q <= b_ok;
      slot_q <= b_slot;
      seq_q <= b_data[SEQ_W-1:0];
      write_index_q <= ring_status[b_ring].write_index;
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        write_index_prev[r] <= ring_status[r].write_index;
        accepted_q[r] <= accepted[r];
        occupancy_q[r] <= 32'(ring_status[r].queued) + 32'(ring_status[r].outstanding);
      end
    end
  end

  logic [NUM_RINGS-1:0] advanced;
  always_comb begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      advanced[r] = ring_status[r].write_index != write_index_prev[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_published <= '0;
      any_published  <= '0;
      seen_published <= '0;
    end else if (check_q && advanced[ring_q]) begin
      last_published[ring_q] <= seq_q;
      any_published[ring_q]  <= 1'b1;
      seen_published[ring_q] <= seen_published[ring_q] + 1'b1;
    end
  end

  // issue order at the first beat of every burst
  logic [NUM_RINGS-1:0][SEQ_W-1:0] last_issued;
  logic [NUM_RINGS-1:0] any_issued;
  logic issue_ring;
  assign issue_ring = wdata[SEQ_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_issued <= '0;
      any_issued  <= '0;
    end else if (wvalid && wready && first_beat) begin
      last_issued[issue_ring] <= wdata[SEQ_W-1:0];
      any_issued[issue_ring]  <= 1'b1;
    end
  end

  // slots in flight or published and unread must never be written
  logic [NUM_RINGS-1:0][SLOTS-1:0] inflight;
  logic [NUM_RINGS-1:0][SLOTS-1:0] unread;
  logic [NUM_RINGS-1:0] reset_pending_q;
  logic aw_ring;
  logic [1:0] aw_slot;

  assign aw_ring = awaddr[9];
  assign aw_slot = (aw_ring == RING_MSG[0]) ? awaddr[5:4] : awaddr[4:3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= '0;
      unread <= '0;
      reset_pending_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        reset_pending_q[r] <= ring_status[r].reset_pending;
        if (read_write[r] || (reset_pending_q[r] && !ring_status[r].reset_pending)) begin
          unread[r] <= '0;
        end else if (check_q && ring_q == r[0] && advanced[r]) begin
          unread[r][slot_q] <= 1'b1;
        end
        for (int unsigned k = 0; k < SLOTS; k++) begin
          if (awvalid && awready && aw_ring == r[0] && aw_slot == k[1:0]) begin
            inflight[r][k] <= 1'b1;
          end else if (b_take && b_ring == r[0] && b_slot == k[1:0]) begin
            inflight[r][k] <= 1'b0;
          end
        end
      end
    end
  end

  // channel stability
  logic aw_hold;
  logic w_hold;
  logic [ADDR_W-1:0] awaddr_q;
  logic [7:0] awlen_q;
  logic [AXI_DATA_W-1:0] wdata_q;
  logic wlast_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_hold  <= 1'b0;
      w_hold   <= 1'b0;
      awaddr_q <= '0;
      awlen_q  <= '0;
      wdata_q  <= '0;
      wlast_q  <= 1'b0;
    end else begin
      aw_hold  <= awvalid && !awready;
      w_hold   <= wvalid && !wready;
      awaddr_q <= awaddr;
      awlen_q  <= awlen;
      wdata_q  <= wdata;
      wlast_q  <= wlast;
    end
  end

  logic [NUM_RINGS-1:0][31:0] in_ring;
  always_comb begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      in_ring[r] = accepted_q[r] - ring_status[r].published - ring_status[r].dropped;
    end
  end

  // each group is its own task, because the solver handles them much faster apart
`ifdef CHECK_ORDER
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      // a published entry sits in the slot W pointed at and is newer than the last one
      if (check_q && advanced[ring_q]) begin
        assert (ok_q);
        assert (slot_q == write_index_q[1:0]);
        assert (!any_published[ring_q] || seq_q > last_published[ring_q]);
      end
      if (check_q && !ok_q) begin
        assert (!advanced[ring_q]);
      end
    end
  end
`endif

`ifdef CHECK_ONCE
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      // each ring issues strictly increasing sequence numbers
      if (wvalid && wready && first_beat && any_issued[issue_ring]) begin
        assert (wdata[SEQ_W-1:0] > last_issued[issue_ring]);
      end
    end
  end
`endif

`ifdef CHECK_OVERWRITE
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      // no overwrite of a slot that is in flight or unread
      if (awvalid && awready) begin
        assert (!inflight[aw_ring][aw_slot]);
        assert (!unread[aw_ring][aw_slot]);
      end
    end
  end
`endif

`ifdef CHECK_COUNT
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      // offered equals published plus dropped plus what the ring holds, counters one cycle late
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        assert (accepted_q[r] == ring_status[r].offered);
        assert (seen_published[r] == ring_status[r].published);
        assert (in_ring[r] == occupancy_q[r]);
      end
    end
  end
`endif

`ifdef CHECK_BUS
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      if (aw_hold) begin
        assert (awvalid && awaddr == awaddr_q && awlen == awlen_q);
      end
      if (w_hold) begin
        assert (wvalid && wdata == wdata_q && wlast == wlast_q);
      end
      if (awvalid) begin
        assert (13'(awaddr[ADDR_W-1:0] & 12'hFFF) + ((13'(awlen) + 13'd1) << 3) <= 13'd4096);
        assert (awid == '0 && awsize == 3'd3 && awburst == 2'b01 && !awlock);
        assert (awcache == 4'b0010 && awprot == 3'b010);
      end
      if (wvalid) begin
        assert (wstrb == '1);
      end
      if (settled) begin
        assert (bready);
      end
    end
  end
`endif

  // age of each fifo entry, and whether AW, W and a response slot stayed ready since
  logic room;
  logic ready;
  logic [NUM_RINGS-1:0] ring_push;
  logic [NUM_RINGS-1:0] ring_pop;
  logic [NUM_RINGS-1:0][1:0] ring_wr;
  logic [NUM_RINGS-1:0][1:0] ring_rd;
  logic [NUM_RINGS-1:0][2:0] ring_count;
  logic [NUM_RINGS-1:0][FIFO_SLOTS-1:0][7:0] age;
  logic [NUM_RINGS-1:0][FIFO_SLOTS-1:0] held;
  logic [NUM_RINGS-1:0][FIFO_SLOTS-1:0] waiting;
  logic [NUM_RINGS-1:0][FIFO_SLOTS-1:0][7:0] budget;
  logic [NUM_RINGS-1:0][7:0] head_wait;
  logic took_q;

  assign room = dut.u_axi.order_push_ready;
  assign ready = awready && wready && room;
  assign ring_push = {dut.u_meas_ring.push, dut.u_msg_ring.push};
  assign ring_pop = {dut.u_meas_ring.pop, dut.u_msg_ring.pop};
  assign ring_wr = {dut.u_meas_ring.u_fifo.wr_ptr, dut.u_msg_ring.u_fifo.wr_ptr};
  assign ring_rd = {dut.u_meas_ring.u_fifo.rd_ptr, dut.u_msg_ring.u_fifo.rd_ptr};
  assign ring_count = {dut.u_meas_ring.fifo_count, dut.u_msg_ring.fifo_count};

  // an entry p places behind the head leaves within the head's wait plus a step for each
  always_comb begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      for (int unsigned k = 0; k < FIFO_SLOTS; k++) begin
        waiting[r][k] = 3'(2'(k[1:0] - ring_rd[r])) < ring_count[r] && held[r][k];
        budget[r][k] = 8'(FIFO_SLOTS - 1 - 32'(2'(k[1:0] - ring_rd[r]))) * 8'(ENTRY_STEP)
            + head_wait[r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
      held <= '0;
      head_wait <= '0;
      took_q <= 1'b0;
    end else begin
      took_q <= dut.u_axi.take;
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        head_wait[r] <= (ring_count[r] == '0 || ring_pop[r] || !ready) ? '0 :
            (head_wait[r] == '1) ? head_wait[r] : head_wait[r] + 1'b1;
        for (int unsigned k = 0; k < FIFO_SLOTS; k++) begin
          if (ring_push[r] && ring_wr[r] == k[1:0]) begin
            age[r][k]  <= '0;
            held[r][k] <= ready;
          end else begin
            age[r][k]  <= (age[r][k] == '1) ? age[r][k] : age[r][k] + 1'b1;
            held[r][k] <= held[r][k] && ready;
          end
        end
      end
    end
  end

`ifdef CHECK_PROGRESS
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      // every entry leaves its fifo within the bound, and its burst starts in the next cycle
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        assert (ring_count[r] <= 3'(FIFO_SLOTS) && 2'(ring_wr[r] - ring_rd[r]) == ring_count[r][1:0]);
        assert (ring_count[r] == '0 || head_wait[r] < ENTRY_STEP);
        for (int unsigned k = 0; k < FIFO_SLOTS; k++) begin
          assert (!waiting[r][k] || age[r][k] <= budget[r][k]);
          assert (!waiting[r][k] || age[r][k] < ENTRY_BOUND);
        end
      end
      assert (!took_q || (awvalid && wvalid));
    end
  end
`endif

  // reachability
  logic halt_seen;
  logic reset_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_seen  <= 1'b0;
      reset_seen <= 1'b0;
    end else begin
      if (ring_status[RING_MSG].halted) begin
        halt_seen <= 1'b1;
      end
      if (ring_status[RING_MSG].reset_pending && ring_status[RING_MSG].outstanding != '0) begin
        reset_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      cover (halt_seen && !ring_status[RING_MSG].halted && check_q && advanced[RING_MSG]);
      cover (reset_seen && !ring_status[RING_MSG].reset_pending && check_q && advanced[RING_MSG]);
      cover (seen_published[RING_MSG] >= 32'd2 && seen_published[RING_MEAS] >= 32'd2);
      cover (ring_status[RING_MSG].outstanding == 3'd4);
      cover (ring_status[RING_MSG].halted && ring_status[RING_MSG].drop_bus >= 32'd3);
      cover (ring_status[RING_MSG].drop_full != '0 && ring_status[RING_MSG].published >= 32'd2);
      cover (ring_status[RING_MEAS].drop_overrun != '0);
    end
  end

endmodule
