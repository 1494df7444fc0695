module drn_host_axi
  import drn_pkg::*;
  import drn_host_pkg::*;
#(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned BEATS_0 = MSG_ENTRY_BEATS,
    parameter int unsigned BEATS_1 = MEAS_ENTRY_BEATS,
    localparam int unsigned MAX_BEATS = (BEATS_0 > BEATS_1) ? BEATS_0 : BEATS_1,
    localparam int unsigned BEAT_COUNT_W = $clog2(MAX_BEATS + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [         NUM_RINGS-1:0]             issue_valid,
    output logic [         NUM_RINGS-1:0]             issue_ready,
    input  logic [         NUM_RINGS-1:0][ADDR_W-1:0] issue_addr,
    input  logic [BEATS_0*AXI_DATA_W-1:0]             entry_0,
    input  logic [BEATS_1*AXI_DATA_W-1:0]             entry_1,
    output logic [         NUM_RINGS-1:0]             resp_valid,
    output logic                                      resp_error,
    output logic [          AXI_ID_W-1:0]             awid,
    output logic [            ADDR_W-1:0]             awaddr,
    output logic [                   7:0]             awlen,
    output logic [                   2:0]             awsize,
    output logic [                   1:0]             awburst,
    output logic                                      awlock,
    output logic [                   3:0]             awcache,
    output logic [                   2:0]             awprot,
    output logic                                      awvalid,
    input  logic                                      awready,
    output logic [        AXI_DATA_W-1:0]             wdata,
    output logic [      AXI_DATA_W/8-1:0]             wstrb,
    output logic                                      wlast,
    output logic                                      wvalid,
    input  logic                                      wready,
    // verilator lint_off UNUSEDSIGNAL
    // bid and bresp[0] are only checked by assertions
    input  logic [          AXI_ID_W-1:0]             bid,
    input  logic [                   1:0]             bresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                      bvalid,
    output logic                                      bready
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0010;
  localparam logic [2:0] PROT_NONSECURE_DATA = 3'b010;
  localparam int unsigned ORDER_COUNT_W = $clog2(MAX_OUTSTANDING + 1);

  logic alive;

  logic [NUM_RINGS-1:0] grant;
  logic grant_index;
  logic grant_valid;
  logic room;
  logic take;

  logic [MAX_BEATS*AXI_DATA_W-1:0] beats;
  logic [BEAT_COUNT_W-1:0] beats_left;
  logic w_last_beat;
  logic w_free;
  logic aw_free;

  logic order_push_ready;
  logic order_valid;
  logic order_ring;
  logic order_pop;
  logic [ORDER_COUNT_W-1:0] order_count;
  logic b_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // burst arbitration between the rings
  drn_rr_arb #(
      .N(NUM_RINGS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (issue_valid),
      .advance    (take),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign w_last_beat = wvalid && wready && wlast;
  assign w_free = (beats_left == '0) || w_last_beat;
  assign aw_free = !awvalid || awready;
  assign room = alive && w_free && aw_free && order_push_ready;
  assign take = grant_valid && room;
  assign issue_ready = take ? grant : '0;

  // address channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      awaddr  <= '0;
      awlen   <= '0;
    end else if (take) begin
      awvalid <= 1'b1;
      awaddr  <= issue_addr[grant_index];
      awlen   <= (grant_index == 1'b0) ? 8'(BEATS_0 - 1) : 8'(BEATS_1 - 1);
    end else if (awready) begin
      awvalid <= 1'b0;
    end
  end

  assign awid = '0;
  assign awsize = SIZE_8_BYTES;
  assign awburst = BURST_INCR;
  assign awlock = 1'b0;
  assign awcache = CACHE_MODIFIABLE;
  assign awprot = PROT_NONSECURE_DATA;

  // data channel, shifted out low beat first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left <= '0;
    end else if (take) begin
      beats_left <= (grant_index == 1'b0) ? BEAT_COUNT_W'(BEATS_0) : BEAT_COUNT_W'(BEATS_1);
    end else if (wvalid && wready) begin
      beats_left <= beats_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      beats <= (grant_index == 1'b0) ? (MAX_BEATS * AXI_DATA_W)'(entry_0)
                                     : (MAX_BEATS * AXI_DATA_W)'(entry_1);
    end else if (wvalid && wready) begin
      beats <= beats >> AXI_DATA_W;
    end
  end

  assign wvalid = beats_left != '0;
  assign wlast  = beats_left == BEAT_COUNT_W'(1);
  assign wdata  = beats[AXI_DATA_W-1:0];
  assign wstrb  = '1;

  // one id, so responses return in issue order
  drn_fifo #(
      .T    (logic),
      .DEPTH(MAX_OUTSTANDING)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(take),
      .push_ready(order_push_ready),
      .push_data (grant_index),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_ring),
      .count     (order_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready <= 1'b0;
    end else begin
      bready <= 1'b1;
    end
  end

  assign b_take = bvalid && bready;
  assign order_pop = b_take && order_valid;
  assign resp_valid = order_pop ? (NUM_RINGS'(1) << order_ring) : '0;
  assign resp_error = bresp[1];

`ifndef SYNTHESIS
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !bready)
  else $error("drn_host_axi: valid or ready during reset");
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ))
  else $error("drn_host_axi: AW changed before awready");
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  ))
  else $error("drn_host_axi: W changed before wready");
  a_no_4k_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 13'(awaddr[11:0]) + ((13'(awlen) + 13'd1) << 3) <= 13'd4096)
  else $error("drn_host_axi: burst at %h crosses 4 KB", awaddr);
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_count <= ORDER_COUNT_W'(MAX_OUTSTANDING))
  else $error("drn_host_axi: too many bursts outstanding");
  a_no_stray_b :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> order_valid)
  else $error("drn_host_axi: B response with no burst outstanding");
  a_bid :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> bid == '0)
  else $error("drn_host_axi: B response with a foreign id");
  a_exokay :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> bresp != 2'b01)
  else $error("drn_host_axi: EXOKAY to a normal write");
`endif

endmodule
