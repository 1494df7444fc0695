module drn_snap_mem
  import drn_pkg::*;
#(
    parameter int unsigned BANKS = 14,
    parameter int unsigned BANK_WORDS = 256,
    parameter int unsigned WORD_W = 256,
    localparam int unsigned WORDS = BANKS * BANK_WORDS,
    localparam int unsigned WORD_ADDR_W = $clog2(WORDS),
    localparam int unsigned ROW_W = $clog2(BANK_WORDS),
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   wr_en,
    input  logic [WORD_ADDR_W-1:0] wr_word,
    input  logic [     WORD_W-1:0] wr_data,
    input  logic                   rd_en,
    input  logic [WORD_ADDR_W-1:0] rd_word,
    output logic                   rd_valid,
    output logic [     WORD_W-1:0] rd_data
);

  logic [WORD_ADDR_W-1:0] word;
  logic [BANK_W-1:0] bank;
  logic [BANK_W-1:0] bank_q;
  logic [BANKS-1:0][WORD_W-1:0] bank_rdata;

  // one port per bank, shared by capture writes and replay reads
  assign word = wr_en ? wr_word : rd_word;
  assign bank = BANK_W'(word >> ROW_W);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    drn_ram_sp #(
        .T    (logic [WORD_W-1:0]),
        .DEPTH(BANK_WORDS)
    ) u_ram (
        .clk  (clk),
        .en   ((wr_en || rd_en) && bank == BANK_W'(b)),
        .we   (wr_en),
        .addr (word[ROW_W-1:0]),
        .wdata(wr_data),
        .rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      bank_q   <= '0;
    end else begin
      rd_valid <= rd_en;
      if (rd_en) begin
        bank_q <= bank;
      end
    end
  end

  assign rd_data = bank_rdata[bank_q];

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_en && rd_en))
  else $error("drn_snap_mem: write and read in one cycle");
  a_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_en || rd_en) |-> word < WORD_ADDR_W'(WORDS))
  else $error("drn_snap_mem: word out of range");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
