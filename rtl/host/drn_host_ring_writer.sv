module drn_host_ring_writer
  import drn_pkg::*;
  import drn_host_pkg::*;
#(
    parameter int unsigned ADDR_W = 40,
    parameter type MSG_T = drn_msg_entry_t,
    parameter type MEAS_T = drn_meas_entry_t,
    parameter int unsigned MEAS_TAG_W = COUNT_W,
    parameter int unsigned MSG_SHIFT = MSG_ENTRY_SHIFT,
    parameter int unsigned MEAS_SHIFT = MEAS_ENTRY_SHIFT
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                msg_valid,
    output logic                                msg_ready,
    input  MSG_T                                msg_entry,
    input  logic                                meas_valid,
    output logic                                meas_ready,
    input  MEAS_T                               meas_entry,
    input  logic             [  MEAS_TAG_W-1:0] meas_tag,
    input  logic             [  MEAS_TAG_W-1:0] meas_epoch,
    input  drn_ring_cfg_t    [   NUM_RINGS-1:0] ring_cfg,
    output drn_ring_status_t [   NUM_RINGS-1:0] ring_status,
    output logic             [    AXI_ID_W-1:0] awid,
    output logic             [      ADDR_W-1:0] awaddr,
    output logic             [             7:0] awlen,
    output logic             [             2:0] awsize,
    output logic             [             1:0] awburst,
    output logic                                awlock,
    output logic             [             3:0] awcache,
    output logic             [             2:0] awprot,
    output logic                                awvalid,
    input  logic                                awready,
    output logic             [  AXI_DATA_W-1:0] wdata,
    output logic             [AXI_DATA_W/8-1:0] wstrb,
    output logic                                wlast,
    output logic                                wvalid,
    input  logic                                wready,
    input  logic             [    AXI_ID_W-1:0] bid,
    input  logic             [             1:0] bresp,
    input  logic                                bvalid,
    output logic                                bready
);

  localparam int unsigned MSG_BEATS = $bits(MSG_T) / AXI_DATA_W;
  localparam int unsigned MEAS_BEATS = $bits(MEAS_T) / AXI_DATA_W;

  logic [NUM_RINGS-1:0] issue_valid;
  logic [NUM_RINGS-1:0] issue_ready;
  logic [NUM_RINGS-1:0][ADDR_W-1:0] issue_addr;
  logic [NUM_RINGS-1:0] resp_valid;
  logic resp_error;
  MSG_T msg_head;
  MEAS_T meas_head;

  // message ring drops when its fifo is full, so drn_msg never waits
  drn_host_ring #(
      .T           (MSG_T),
      .TAG_W       (1),
      .FIFO_DEPTH  (MSG_FIFO_DEPTH),
      .DROP_ON_FULL(1'b1),
      .EPOCH_CHECK (1'b0),
      .ENTRY_SHIFT (MSG_SHIFT),
      .ADDR_W      (ADDR_W)
  ) u_msg_ring (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (msg_valid),
      .in_ready   (msg_ready),
      .in_entry   (msg_entry),
      .in_tag     (1'b0),
      .current_tag(1'b0),
      .cfg        (ring_cfg[RING_MSG]),
      .status     (ring_status[RING_MSG]),
      .issue_valid(issue_valid[RING_MSG]),
      .issue_ready(issue_ready[RING_MSG]),
      .issue_entry(msg_head),
      .issue_addr (issue_addr[RING_MSG]),
      .resp_valid (resp_valid[RING_MSG]),
      .resp_error (resp_error)
  );

  // measurement ring holds drn_corr back when its fifo is full
  drn_host_ring #(
      .T           (MEAS_T),
      .TAG_W       (MEAS_TAG_W),
      .FIFO_DEPTH  (MEAS_FIFO_DEPTH),
      .DROP_ON_FULL(1'b0),
      .EPOCH_CHECK (1'b1),
      .ENTRY_SHIFT (MEAS_SHIFT),
      .ADDR_W      (ADDR_W)
  ) u_meas_ring (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (meas_valid),
      .in_ready   (meas_ready),
      .in_entry   (meas_entry),
      .in_tag     (meas_tag),
      .current_tag(meas_epoch),
      .cfg        (ring_cfg[RING_MEAS]),
      .status     (ring_status[RING_MEAS]),
      .issue_valid(issue_valid[RING_MEAS]),
      .issue_ready(issue_ready[RING_MEAS]),
      .issue_entry(meas_head),
      .issue_addr (issue_addr[RING_MEAS]),
      .resp_valid (resp_valid[RING_MEAS]),
      .resp_error (resp_error)
  );

  drn_host_axi #(
      .ADDR_W (ADDR_W),
      .BEATS_0(MSG_BEATS),
      .BEATS_1(MEAS_BEATS)
  ) u_axi (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue_valid(issue_valid),
      .issue_ready(issue_ready),
      .issue_addr (issue_addr),
      .entry_0    (msg_head),
      .entry_1    (meas_head),
      .resp_valid (resp_valid),
      .resp_error (resp_error),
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
      .bid        (bid),
      .bresp      (bresp),
      .bvalid     (bvalid),
      .bready     (bready)
  );

`ifndef SYNTHESIS
  // age of each fifo entry, and whether AW, W and a response slot stayed ready since
  localparam int unsigned FIFO_DEPTH = MSG_FIFO_DEPTH;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned ENTRY_BOUND = FIFO_DEPTH * (MSG_BEATS + MEAS_BEATS + 2);
  localparam int unsigned AGE_W = $clog2(ENTRY_BOUND + 2);

  logic axi_ready;
  logic [NUM_RINGS-1:0] fifo_push;
  logic [NUM_RINGS-1:0][FIFO_PTR_W-1:0] fifo_wr;
  logic [NUM_RINGS-1:0][FIFO_PTR_W-1:0] fifo_rd;
  logic [NUM_RINGS-1:0][FIFO_PTR_W:0] fifo_count;
  logic [NUM_RINGS-1:0][FIFO_DEPTH-1:0][AGE_W-1:0] entry_age;
  logic [NUM_RINGS-1:0][FIFO_DEPTH-1:0] entry_held;
  logic [NUM_RINGS-1:0][FIFO_DEPTH-1:0] entry_waiting;
  logic entry_bound_met;
  logic took_q;

  assign axi_ready = awready && wready && u_axi.order_push_ready;
  assign fifo_push = {u_meas_ring.push, u_msg_ring.push};
  assign fifo_wr = {u_meas_ring.u_fifo.wr_ptr, u_msg_ring.u_fifo.wr_ptr};
  assign fifo_rd = {u_meas_ring.u_fifo.rd_ptr, u_msg_ring.u_fifo.rd_ptr};
  assign fifo_count = {u_meas_ring.u_fifo.count, u_msg_ring.u_fifo.count};

  always_comb begin
    entry_bound_met = 1'b1;
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      for (int unsigned k = 0; k < FIFO_DEPTH; k++) begin
        entry_waiting[r][k] = entry_held[r][k] &&
            (FIFO_PTR_W + 1)'(FIFO_PTR_W'(k) - fifo_rd[r]) < fifo_count[r];
        if (entry_waiting[r][k] && 32'(entry_age[r][k]) >= ENTRY_BOUND) begin
          entry_bound_met = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_age  <= '0;
      entry_held <= '0;
      took_q     <= 1'b0;
    end else begin
      took_q <= u_axi.take;
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        for (int unsigned k = 0; k < FIFO_DEPTH; k++) begin
          if (fifo_push[r] && fifo_wr[r] == FIFO_PTR_W'(k)) begin
            entry_age[r][k]  <= '0;
            entry_held[r][k] <= axi_ready;
          end else begin
            entry_age[r][k]  <= (entry_age[r][k] == '1) ? entry_age[r][k] : entry_age[r][k] + 1'b1;
            entry_held[r][k] <= entry_held[r][k] && axi_ready;
          end
        end
      end
    end
  end

  a_entry_bound :
  assert property (@(posedge clk) disable iff (!rst_n) entry_bound_met)
  else $error("drn_host_ring_writer: entry waited %0d cycles with AXI ready", ENTRY_BOUND);
  a_burst_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) took_q |-> awvalid && wvalid)
  else $error("drn_host_ring_writer: burst did not start after its grant");

  initial begin
    assert ($bits(MSG_T) == MSG_BEATS * AXI_DATA_W && $bits(MEAS_T) == MEAS_BEATS * AXI_DATA_W)
    else $fatal(1, "drn_host_ring_writer: entry types must be whole beats");
    assert (MSG_BEATS * AXI_DATA_W / 8 == (1 << MSG_SHIFT)
        && MEAS_BEATS * AXI_DATA_W / 8 == (1 << MEAS_SHIFT))
    else $fatal(1, "drn_host_ring_writer: entry shift does not match the entry size");
    assert (MSG_FIFO_DEPTH == MEAS_FIFO_DEPTH && FIFO_DEPTH == (1 << FIFO_PTR_W))
    else $fatal(1, "drn_host_ring_writer: the entry age check needs equal power-of-two fifos");
  end
`endif

endmodule
