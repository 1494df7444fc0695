module drn_trk_cordic
  import drn_trk_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic                          in_linear,
    input  logic                          in_costas,
    input  logic signed [CORDIC_IN_W-1:0] in_x,
    input  logic signed [CORDIC_IN_W-1:0] in_y,
    input  logic        [      TAG_W-1:0] in_tag,
    output logic                          out_valid,
    output logic        [      TAG_W-1:0] out_tag,
    output logic signed [    ANGLE_W-1:0] out_z,
    output logic        [      MAG_W-1:0] out_mag
);

  localparam int unsigned W = 30;
  localparam int unsigned GUARD = 2;
  localparam logic [ANGLE_W-1:0] HALF_CYCLE = ANGLE_W'(1) << (ANGLE_W - 1);
  localparam logic [ANGLE_W-1:0] UNIT_RATIO = ANGLE_W'(1) << 16;

  // atan(2^-i) in 2^-20 cycle
  localparam logic [ANGLE_W-1:0] ATAN[CORDIC_STAGES] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5
  };

  typedef struct packed {
    logic linear;
    logic [TAG_W-1:0] tag;
    logic signed [W-1:0] x;
    logic signed [W-1:0] y;
    logic [ANGLE_W-1:0] z;
  } stage_t;

  stage_t stage[CORDIC_STAGES+1];
  logic [CORDIC_STAGES:0] valid;
  stage_t first;
  logic signed [W-1:0] x_in;
  logic signed [W-1:0] y_in;

  // input stage
  assign x_in = W'(in_x) <<< GUARD;
  assign y_in = W'(in_y) <<< GUARD;

  always_comb begin
    first.linear = in_linear;
    first.tag = in_tag;
    first.x = x_in;
    first.y = y_in;
    first.z = '0;
    if (!in_linear && x_in < 0) begin
      first.x = -x_in;
      first.y = -y_in;
      first.z = in_costas ? '0 : HALF_CYCLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[CORDIC_STAGES-1:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage[0] <= first;
  end

  // iterations
  for (genvar i = 0; i < CORDIC_STAGES; i++) begin : g_iter
    stage_t cur;
    stage_t nxt;
    logic signed [W-1:0] x_shift;
    logic signed [W-1:0] y_shift;

    assign cur = stage[i];
    assign x_shift = cur.x >>> i;
    assign y_shift = cur.y >>> i;

    always_comb begin
      nxt = cur;
      if (cur.linear) begin
        if (cur.y >= 0) begin
          nxt.y = cur.y - x_shift;
          nxt.z = cur.z + (UNIT_RATIO >> i);
        end else begin
          nxt.y = cur.y + x_shift;
          nxt.z = cur.z - (UNIT_RATIO >> i);
        end
      end else begin
        if (cur.y >= 0) begin
          nxt.x = cur.x + y_shift;
          nxt.y = cur.y - x_shift;
          nxt.z = cur.z + ATAN[i];
        end else begin
          nxt.x = cur.x - y_shift;
          nxt.y = cur.y + x_shift;
          nxt.z = cur.z - ATAN[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      stage[i+1] <= nxt;
    end
  end

  assign out_valid = valid[CORDIC_STAGES];
  assign out_tag = stage[CORDIC_STAGES].tag;
  assign out_z = stage[CORDIC_STAGES].z;
  assign out_mag = MAG_W'(stage[CORDIC_STAGES].x >>> GUARD);

`ifndef SYNTHESIS
  a_linear_positive :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_linear |-> in_x >= 0)
  else $error("drn_trk_cordic: ratio with negative divisor");
`endif

endmodule
