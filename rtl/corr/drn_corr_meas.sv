module drn_corr_meas
  import drn_pkg::*;
  import drn_corr_pkg::*;
#(
    localparam int unsigned SLOTS = SLOTS_PER_ENGINE
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           hand_valid,
    input  logic              [SLOT_W-1:0] hand_slot,
    input  logic                           hand_bank,
    input  logic                           hand_go,
    input  drn_corr_meas_in_t              hand,
    input  logic              [       1:0] epoch_hit,
    input  logic              [ SLOTS-1:0] carrier_sense,
    input  logic                           read,
    input  logic              [SLOT_W-1:0] read_slot,
    output drn_corr_meas_t                 read_data,
    output logic                           done
);

  localparam int unsigned FIRST_STAGE = 5;
  localparam int unsigned LATCH_STAGE = 8;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic bank;
    logic go;
    drn_corr_meas_in_t fields;
  } stage_t;

  // stages 5 to 8, measured fields of the visit
  logic   [LATCH_STAGE:FIRST_STAGE] valid_q;
  stage_t [LATCH_STAGE:FIRST_STAGE] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATCH_STAGE-1:FIRST_STAGE], hand_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_q <= {
      stage_q[LATCH_STAGE-1:FIRST_STAGE],
      stage_t'{slot: hand_slot, bank: hand_bank, go: hand_go, fields: hand}
    };
  end

  // stage 8 latch
  stage_t stage;
  drn_corr_meas_t latch;
  logic write;
  logic sense;

  assign stage = stage_q[LATCH_STAGE];
  assign sense = carrier_sense[stage.slot];

  always_comb begin
    latch = '0;
    latch.gen = stage.fields.gen;
    if (stage.go) begin
      latch.active = 1'b1;
      latch.epoch = stage.fields.epoch;
      latch.chip = stage.fields.index;
      latch.code_fraction = stage.fields.code_phase;
      // half a cycle of frame sync added to the 64-bit phase {K, theta}
      latch.carrier_cycles = stage.fields.carrier_cycles +
          32'(sense && stage.fields.carrier_phase[31]);
      latch.carrier_fraction = stage.fields.carrier_phase ^ {sense, 31'd0};
      latch.carrier_word = stage.fields.carrier_word;
      latch.cn0 = stage.fields.cn0;
      latch.lock = stage.fields.lock;
    end
  end

  assign write = valid_q[LATCH_STAGE] && epoch_hit[stage.bank];

  drn_ram_1r1w #(
      .T    (drn_corr_meas_t),
      .DEPTH(SLOTS),
      .MACRO(1'b1)
  ) u_meas_buffer (
      .clk  (clk),
      .we   (write),
      .waddr(stage.slot),
      .wdata(latch),
      .re   (read),
      .raddr(read_slot),
      .rdata(read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= write && stage.slot == SLOT_W'(SLOTS - 1);
    end
  end

`ifndef SYNTHESIS
  // the latches of the last 10 cycles, which must be one sweep and so one sample
  logic [SLOTS-1:0] check_write;
  logic [SLOTS-1:0][SLOT_W-1:0] check_slot;
  logic check_sweep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_write <= '0;
    end else begin
      check_write <= {check_write[SLOTS-2:0], write};
    end
  end

  always_ff @(posedge clk) begin
    check_slot <= {check_slot[SLOTS-2:0], stage.slot};
  end

  always_comb begin
    check_sweep = check_write == '1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (check_slot[slot] != SLOT_W'(SLOTS - 1 - slot)) begin
        check_sweep = 1'b0;
      end
    end
  end

  a_meas_one_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> check_sweep)
  else $error("drn_corr_meas: slots latched an epoch outside one sweep");
`endif

endmodule
