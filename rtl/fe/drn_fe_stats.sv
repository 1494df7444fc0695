module drn_fe_stats
  import drn_pkg::*;
#(
    parameter  int unsigned LEN_W = 20,
    localparam int unsigned MAG_W = LEN_W + 4,
    localparam int unsigned POW_W = LEN_W + 7,
    localparam int unsigned CODES = 16
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [LEN_W-1:0]            window_len,
    input  logic [LEN_W-1:0]            sat_limit,
    input  logic                        restart,
    input  logic                        x_valid,
    input  logic [      3:0]            x_i,
    input  logic [      3:0]            x_q,
    input  logic                        blank,
    output logic [     15:0]            seq,
    output logic [MAG_W-1:0]            mag_sum,
    output logic [POW_W-1:0]            pow_sum,
    output logic [LEN_W-1:0]            sat_count,
    output logic [LEN_W-1:0]            blank_count,
    output logic [CODES-1:0][LEN_W-1:0] hist_i,
    output logic [CODES-1:0][LEN_W-1:0] hist_q,
    output logic                        evt_sat
);

  localparam logic [3:0] CODE_MIN = 4'b1000;
  localparam logic [3:0] CODE_MAX = 4'b0111;

  // stage fields: codes, saturation and magnitude travel beside the squares
  typedef struct packed {
    logic [3:0] code_i;
    logic [3:0] code_q;
    logic sat;
    logic [4:0] mag;
  } fields_t;

  fields_t fields_in;
  fields_t [2:0] fields;
  logic [2:0] stage_valid;
  logic [7:0] square_i;
  logic [7:0] square_q;
  logic [7:0] power;
  logic acc_valid;
  logic flush;

  logic [LEN_W-1:0] count;
  logic [LEN_W-1:0] window_last;
  logic [MAG_W-1:0] acc_mag;
  logic [POW_W-1:0] acc_pow;
  logic [LEN_W-1:0] acc_sat;
  logic [LEN_W-1:0] acc_blank;
  logic [CODES-1:0][LEN_W-1:0] acc_hist_i;
  logic [CODES-1:0][LEN_W-1:0] acc_hist_q;

  function automatic logic [3:0] magnitude(logic [3:0] code);
    return code[3] ? 4'(-code) : code;
  endfunction

  assign fields_in = '{
          code_i: x_i,
          code_q: x_q,
          sat: x_i == CODE_MIN || x_i == CODE_MAX || x_q == CODE_MIN || x_q == CODE_MAX,
          mag: 5'(magnitude(x_i)) + 5'(magnitude(x_q))
      };

  // squares
  drn_mult #(
      .A_W   (4),
      .B_W   (4),
      .SIGNED(1'b1)
  ) u_square_i (
      .clk(clk),
      .a  (x_i),
      .b  (x_i),
      .p  (square_i)
  );

  drn_mult #(
      .A_W   (4),
      .B_W   (4),
      .SIGNED(1'b1)
  ) u_square_q (
      .clk(clk),
      .a  (x_q),
      .b  (x_q),
      .p  (square_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[1:0], x_valid};
    end
  end

  always_ff @(posedge clk) begin
    fields[0] <= fields_in;
    fields[1] <= fields[0];
    fields[2] <= fields[1];
    power <= square_i + square_q;
  end

  // index of a window's last sample, so the end test is a plain compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_last <= '0;
    end else begin
      window_last <= (window_len == '0) ? '0 : window_len - 1'b1;
    end
  end

  // accumulate
  assign acc_valid = stage_valid[2] && !restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      acc_mag <= '0;
      acc_pow <= '0;
      acc_sat <= '0;
      acc_blank <= '0;
      acc_hist_i <= '0;
      acc_hist_q <= '0;
      flush <= 1'b0;
    end else if (restart || flush) begin
      count <= '0;
      acc_mag <= '0;
      acc_pow <= '0;
      acc_sat <= '0;
      acc_blank <= '0;
      acc_hist_i <= '0;
      acc_hist_q <= '0;
      flush <= 1'b0;
    end else if (acc_valid) begin
      count <= count + 1'b1;
      acc_mag <= acc_mag + MAG_W'(fields[2].mag);
      acc_pow <= acc_pow + POW_W'(power);
      acc_sat <= acc_sat + LEN_W'(fields[2].sat);
      acc_blank <= acc_blank + LEN_W'(blank);
      acc_hist_i[fields[2].code_i] <= acc_hist_i[fields[2].code_i] + 1'b1;
      acc_hist_q[fields[2].code_q] <= acc_hist_q[fields[2].code_q] + 1'b1;
      flush <= count >= window_last;
    end
  end

  // readable copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq <= '0;
      mag_sum <= '0;
      pow_sum <= '0;
      sat_count <= '0;
      blank_count <= '0;
      hist_i <= '0;
      hist_q <= '0;
      evt_sat <= 1'b0;
    end else begin
      evt_sat <= flush && acc_sat > sat_limit;
      if (flush) begin
        seq <= seq + 1'b1;
        mag_sum <= acc_mag;
        pow_sum <= acc_pow;
        sat_count <= acc_sat;
        blank_count <= acc_blank;
        hist_i <= acc_hist_i;
        hist_q <= acc_hist_q;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the asynchronous reset, which is no synchronous use of it
  a_flush_once :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush)
  else $error("drn_fe_stats: flush held");
  // a shorter STAT_LEN lands together with the restart that clears the count
  a_count_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_len != '0 && !flush && !restart |-> count < window_len)
  else $error("drn_fe_stats: window overran its length");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
