module drn_corr_meas
  import drn_pkg::*;
  import drn_corr_pkg::*;
#(
    localparam int unsigned SLOTS = SLOTS_PER_ENGINE
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        stage_valid,
    input  logic           [ SLOTS-1:0] carrier_sense,
    // verilator lint_off UNUSEDSIGNAL
    // the latch takes a few fields of the stage record
    input  drn_corr_work_t              stage,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        read,
    input  logic           [SLOT_W-1:0] read_slot,
    output drn_corr_meas_t              read_data,
    output logic                        done
);

  // stage 8 latch
  drn_corr_meas_t latch;
  logic write;
  logic sense;

  assign sense = carrier_sense[stage.slot];

  always_comb begin
    latch = '0;
    latch.gen = stage.nco.gen;
    if (stage.go) begin
      latch.active = 1'b1;
      latch.epoch = stage.nco.epoch;
      latch.chip = stage.index;
      latch.code_fraction = stage.nco.code_phase;
      // half a cycle of frame sync added to the 64-bit phase {K, theta}
      latch.carrier_cycles = stage.nco.carrier_cycles + 32'(sense && stage.nco.carrier_phase[31]);
      latch.carrier_fraction = stage.nco.carrier_phase ^ {sense, 31'd0};
      latch.carrier_word = stage.nco.carrier_word;
      latch.cn0 = stage.nco.cn0;
      latch.lock = stage.nco.lock;
    end
  end

  assign write = stage_valid && stage.epoch_hit;

  drn_ram_1r1w #(
      .T    (drn_corr_meas_t),
      .DEPTH(SLOTS)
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
  logic [SLOTS-1:0][COUNT_W-1:0] check_count;

  always_ff @(posedge clk) begin
    if (write) begin
      check_count[stage.slot] <= stage.count;
    end
  end

  a_meas_same_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> check_count == {SLOTS{check_count[0]}})
  else $error("drn_corr_meas: slots latched different sample counts for one epoch");
`endif

endmodule
