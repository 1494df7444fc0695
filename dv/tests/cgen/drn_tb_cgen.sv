module drn_tb_cgen
  import drn_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic [       3:0] slot,
    input  logic              load,
    input  drn_code_t         code,
    input  logic              advance,
    output logic              chip,
    output logic [CHIP_W-1:0] index,
    output logic              last,
    input  logic              single_load,
    input  drn_code_t         single_code,
    input  logic              single_advance,
    output logic              single_chip,
    output logic [CHIP_W-1:0] single_index,
    output logic              single_last
);

  // ten slots, as in a correlator engine
  drn_cgen #(
      .SLOTS(SLOTS_PER_ENGINE)
  ) u_slots (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (slot),
      .load   (load),
      .code   (code),
      .advance(advance),
      .chip   (chip),
      .index  (index),
      .last   (last)
  );

  // one slot, as in acquisition
  drn_cgen #(
      .SLOTS(1)
  ) u_single (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (1'b0),
      .load   (single_load),
      .code   (single_code),
      .advance(single_advance),
      .chip   (single_chip),
      .index  (single_index),
      .last   (single_last)
  );

endmodule
