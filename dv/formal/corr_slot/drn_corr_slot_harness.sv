module drn_corr_slot_harness
  import drn_pkg::*;
  import drn_corr_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input drn_tick_t                tick,
    input drn_sample_t              sample,
    input logic                     noise,
    input logic                     epoch_hit,
    input logic                     mbox_write,
    input logic        [SLOT_W-1:0] mbox_slot,
    input drn_mbox_t                mbox,
    input logic                     ack_pop,
    input logic                     dump_pop,
    input logic                     meas_read,
    input logic        [SLOT_W-1:0] meas_slot
);

  localparam int unsigned SLOTS = SLOTS_PER_ENGINE;
  localparam logic [3:0] IDLE = 4'hF;

  logic [SLOTS-1:0] mbox_empty;
  logic ack_valid;
  drn_mbox_ack_t ack;
  logic dump_valid;
  drn_dump_t dump;
  drn_corr_meas_t meas_data;
  logic meas_done;
  drn_corr_status_t [SLOTS-1:0] status;
  logic evt_late;
  logic evt_discard;
  logic evt_dump_drop;

  drn_corr_engine #(
      .NUM_INPUTS(1),
      .ENGINE    (0)
  ) u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick         (tick),
      .samples      (sample),
      .noise        (noise),
      .epoch_hit    (epoch_hit),
      .mbox_write   (mbox_write),
      .mbox_slot    (mbox_slot),
      .mbox         (mbox),
      .mbox_empty   (mbox_empty),
      .ack_valid    (ack_valid),
      .ack_pop      (ack_pop),
      .ack          (ack),
      .dump_valid   (dump_valid),
      .dump_pop     (dump_pop),
      .dump         (dump),
      .meas_read    (meas_read),
      .meas_slot    (meas_slot),
      .meas_data    (meas_data),
      .meas_done    (meas_done),
      .status       (status),
      .evt_late     (evt_late),
      .evt_discard  (evt_discard),
      .evt_dump_drop(evt_dump_drop)
  );

  // reference schedule counted from the tick
  localparam int unsigned CGEN_STAGE = 3;
  localparam int unsigned NCO_WRITE_STAGE = 4;
  localparam int unsigned ACC_READ_STAGE = 5;
  localparam int unsigned ACC_WRITE_STAGE = 7;
  localparam int unsigned DELAYS = ACC_WRITE_STAGE;

  logic started = 1'b0;
  logic [3:0] since;
  logic [DELAYS:1] read_valid_delay;
  logic [DELAYS:1][SLOT_W-1:0] read_slot_delay;
  logic expect_read;
  logic [SLOT_W-1:0] expect_read_slot;
  logic [SLOTS-1:0] valid_bits_before;
  logic [SLOTS-1:0] valid_bits_set;
  logic reset_before;

  assign expect_read = since < 4'(SLOTS);
  assign expect_read_slot = SLOT_W'(since);

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      since <= IDLE;
      read_valid_delay <= '0;
    end else begin
      if (tick.valid) begin
        since <= '0;
      end else if (since != IDLE) begin
        since <= since + 1'b1;
      end
      read_valid_delay <= {read_valid_delay[DELAYS-1:1], expect_read};
    end
    read_slot_delay <= {read_slot_delay[DELAYS-1:1], expect_read_slot};
    valid_bits_before <= u_engine.u_nco.ctx_valid;
    reset_before <= !rst_n;
  end

  // the valid bit that the write of stage 4 may set, one cycle later
  always_comb begin
    valid_bits_set = '0;
    if (read_valid_delay[NCO_WRITE_STAGE+1]) begin
      valid_bits_set[read_slot_delay[NCO_WRITE_STAGE+1]] = 1'b1;
    end
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (!tick.valid || since >= 4'(SLOTS - 1));
    assume (!mbox_write || (mbox_slot < SLOT_W'(SLOTS) && mbox_empty[mbox_slot]));
    assume (!ack_pop || ack_valid);
    assume (!dump_pop || dump_valid);
    assume (!meas_read || meas_slot < SLOT_W'(SLOTS));
  end

  // exclusivity of both context register files, the code generator and the valid bits
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert ((u_engine.u_nco.u_ctx.re == expect_read) &&
          (!expect_read || u_engine.u_nco.u_ctx.raddr == expect_read_slot) &&
          (u_engine.u_nco.u_ctx.we == read_valid_delay[NCO_WRITE_STAGE]) &&
          (!read_valid_delay[NCO_WRITE_STAGE] ||
           u_engine.u_nco.u_ctx.waddr == read_slot_delay[NCO_WRITE_STAGE]) &&
          (u_engine.u_accum.u_ctx.re == read_valid_delay[ACC_READ_STAGE]) &&
          (!read_valid_delay[ACC_READ_STAGE] ||
           u_engine.u_accum.u_ctx.raddr == read_slot_delay[ACC_READ_STAGE]) &&
          (u_engine.u_accum.u_ctx.we == read_valid_delay[ACC_WRITE_STAGE]) &&
          (!read_valid_delay[ACC_WRITE_STAGE] ||
           u_engine.u_accum.u_ctx.waddr == read_slot_delay[ACC_WRITE_STAGE]) &&
          (read_valid_delay[CGEN_STAGE] ||
           (!u_engine.u_nco.u_cgen.load && !u_engine.u_nco.u_cgen.advance)) &&
          (!read_valid_delay[CGEN_STAGE] ||
           u_engine.u_nco.u_cgen.slot == read_slot_delay[CGEN_STAGE]) &&
          (reset_before ||
           (u_engine.u_nco.ctx_valid & ~(valid_bits_before | valid_bits_set)) == '0) &&
          (reset_before || (valid_bits_before & ~u_engine.u_nco.ctx_valid) == '0));
    end
  end

endmodule
