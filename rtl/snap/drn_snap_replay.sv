module drn_snap_replay
  import drn_pkg::*;
#(
    parameter int unsigned WORDS = 3584,
    parameter int unsigned LANES = 64,
    localparam int unsigned WORD_ADDR_W = $clog2(WORDS),
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned WORD_W = LANES * $bits(drn_snap_sample_t)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start,
    input  drn_replay_req_t                    req,
    input  logic                               abort,
    output logic                               busy,
    output logic                               rd_en,
    output logic             [WORD_ADDR_W-1:0] rd_word,
    input  logic                               rd_valid,
    input  logic             [     WORD_W-1:0] rd_data,
    output logic                               replay_valid,
    output drn_snap_sample_t                   replay_sample
);

  localparam int unsigned PREFETCH = 2;
  localparam int unsigned LEVEL_W = $clog2(PREFETCH + 1);

  logic [WORD_ADDR_W-1:0] fetch_word;
  logic [SNAP_ADDR_W-LANE_W:0] fetch_left;
  logic [SNAP_ADDR_W-1:0] remaining;
  logic [LANE_W-1:0] lane;
  logic streaming;
  logic stream_go;
  logic take;
  logic word_done;

  logic [WORD_W-1:0] head;
  logic head_valid;
  logic [LEVEL_W-1:0] level;
  logic push_ready;
  logic [LEVEL_W:0] reserved;

  assign busy = remaining != '0 || fetch_left != '0 || rd_valid || head_valid;

  // prefetch, a read issued only while its word has a free fifo entry
  assign reserved = (LEVEL_W + 1)'(level) + (LEVEL_W + 1)'(rd_valid);
  assign rd_en = !abort && fetch_left != '0 && reserved < (LEVEL_W + 1)'(PREFETCH);
  assign rd_word = fetch_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_word <= '0;
      fetch_left <= '0;
    end else if (abort) begin
      fetch_left <= '0;
    end else if (start) begin
      // a replay of length 0 reads nothing
      fetch_word <= WORD_ADDR_W'(req.start >> LANE_W);
      fetch_left <= (req.length == '0) ? '0 : (SNAP_ADDR_W - LANE_W + 1)'(
          ((SNAP_ADDR_W + 1)'(req.start[LANE_W-1:0]) + (SNAP_ADDR_W + 1)'(req.length)
          + (SNAP_ADDR_W + 1)'(LANES - 1)) >> LANE_W);
    end else if (rd_en) begin
      fetch_word <= (fetch_word == WORD_ADDR_W'(WORDS - 1)) ? '0 : fetch_word + 1'b1;
      fetch_left <= fetch_left - 1'b1;
    end
  end

  drn_fifo #(
      .T    (logic [WORD_W-1:0]),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (abort),
      .push_valid(rd_valid && !abort),
      .push_ready(push_ready),
      .push_data (rd_data),
      .pop_valid (head_valid),
      .pop_ready (take && word_done),
      .pop_data  (head),
      .count     (level)
  );

  // streaming starts only with two words in hand (or every word of a short replay), so a
  // start near the end of a word cannot leave a gap
  assign stream_go = head_valid && (level == LEVEL_W'(PREFETCH) || (fetch_left == '0 && !rd_valid));
  assign take = !abort && remaining != '0 && (streaming || stream_go);
  assign word_done = lane == LANE_W'(LANES - 1) || remaining == SNAP_ADDR_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining <= '0;
      lane <= '0;
      streaming <= 1'b0;
    end else if (abort) begin
      remaining <= '0;
      streaming <= 1'b0;
    end else if (start) begin
      remaining <= req.length;
      lane <= req.start[LANE_W-1:0];
      streaming <= 1'b0;
    end else if (take) begin
      remaining <= remaining - 1'b1;
      lane <= lane + 1'b1;
      streaming <= remaining != SNAP_ADDR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid  <= 1'b0;
      replay_sample <= '0;
    end else begin
      replay_valid <= take;
      if (take) begin
        replay_sample <= head[lane*$bits(drn_snap_sample_t)+:$bits(drn_snap_sample_t)];
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("drn_snap_replay: start while busy");
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !abort |-> push_ready)
  else $error("drn_snap_replay: prefetch overflow");
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) streaming && !abort |-> head_valid)
  else $error("drn_snap_replay: stream ran dry");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
