module drn_acq_code
  import drn_pkg::*;
  import drn_acq_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        fill_start,
    input  drn_code_t                   code,
    output logic                        fill_busy,
    input  logic                        rd_en,
    input  logic      [CODE_ADDR_W-1:0] rd_addr,
    output logic      [CODE_WORD_W-1:0] rd_data
);

  logic                   chip;
  logic [     CHIP_W-1:0] index;
  logic                   last;
  logic [CODE_WORD_W-1:0] pack;
  logic [CODE_WORD_W-1:0] pack_next;
  logic                   word_done;
  logic                   ram_en;
  logic                   ram_we;
  logic [CODE_ADDR_W-1:0] ram_addr;

  drn_cgen #(
      .SLOTS(1)
  ) u_cgen (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (1'b0),
      .load   (fill_start),
      .code   (code),
      .advance(fill_busy),
      .chip   (chip),
      .index  (index),
      .last   (last)
  );

  // pack sixteen chips per word
  always_comb begin
    pack_next = pack;
    pack_next[index[3:0]] = chip;
  end

  assign word_done = fill_busy && (index[3:0] == 4'hF || last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy <= 1'b0;
    end else if (fill_start) begin
      fill_busy <= 1'b1;
    end else if (fill_busy && last) begin
      fill_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_busy) begin
      pack <= pack_next;
    end
  end

  // fill and replay never overlap, so the port needs no arbitration
  assign ram_en   = word_done || rd_en;
  assign ram_we   = word_done;
  assign ram_addr = word_done ? CODE_ADDR_W'(index >> 4) : rd_addr;

  drn_ram_sp #(
      .T    (logic [CODE_WORD_W-1:0]),
      .DEPTH(CODE_WORDS)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(pack_next),
      .rdata(rd_data)
  );

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_no_read_during_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill_busy |-> !rd_en)
  else $error("drn_acq_code: code RAM read during fill");
  a_fill_not_restarted :
  assert property (@(posedge clk) disable iff (!rst_n) fill_start |-> !fill_busy)
  else $error("drn_acq_code: fill restarted while busy");
  a_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_start |-> code.length == CHIP_W'(CODE_LENGTH))
  else $error("drn_acq_code: code length other than 10230");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
