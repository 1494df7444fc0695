module drn_acq_fft
  import drn_pkg::*;
  import drn_acq_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic        [BIN_W-1:0]            in_pos,
    input  logic signed [      1:0][FFT_W-1:0] in_data,
    output logic                               out_valid,
    output logic        [BIN_W-1:0]            out_pos,
    output logic signed [      1:0][FFT_W-1:0] out_data
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned SPAN[STAGES] = '{16, 8, 4, 2, 1};
  localparam int unsigned KIND[STAGES] = '{2, 2, 2, 1, 0};

  logic [STAGES:0] valid;
  logic [STAGES:0][BIN_W-1:0] pos;
  logic signed [STAGES:0][1:0][FFT_W-1:0] data;

  assign valid[0] = in_valid;
  assign pos[0]   = in_pos;
  assign data[0]  = in_data;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    drn_acq_fft_stage #(
        .SPAN   (SPAN[s]),
        .TWIDDLE(KIND[s])
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid[s]),
        .in_pos   (pos[s]),
        .in_data  (data[s]),
        .out_valid(valid[s+1]),
        .out_pos  (pos[s+1]),
        .out_data (data[s+1])
    );
  end

  // output position n carries bin bitrev(n)
  assign out_valid = valid[STAGES];
  assign out_pos   = pos[STAGES];
  assign out_data  = data[STAGES];

endmodule
