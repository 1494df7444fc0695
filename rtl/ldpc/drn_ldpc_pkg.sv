package drn_ldpc_pkg;

  import drn_pkg::*;

  // sizes
  localparam int unsigned GF_SIZE = 1 << GF_BITS;
  localparam int unsigned LIST_LEN = 16;
  localparam int unsigned MET_W = 7;
  localparam logic [MET_W-1:0] MET_MAX = '1;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned EDGES = LDPC_ROWS * LDPC_ROW_WEIGHT;
  localparam int unsigned EDGE_W = $clog2(EDGES);
  localparam int unsigned COL_W = 8;
  localparam int unsigned ROW_W = 7;
  localparam int unsigned VAR_W = $clog2(LDPC_N);
  localparam int unsigned MSG_ADDR_W = $clog2(2 * LDPC_N);
  localparam int unsigned SLOT_CYCLES = 16;
  localparam int unsigned SLOT_PHASE_W = 4;
  localparam int unsigned SELECT_LATENCY = 19;

  localparam int unsigned MAG_W = SOFT_W - 1;
  localparam int unsigned HALF_BITS = GF_BITS / 2;
  localparam int unsigned HALF_SIZE = 1 << HALF_BITS;
  localparam int unsigned HALF_SUM_W = MET_W;

  typedef logic [GF_BITS-1:0] gf_t;
  typedef logic [MET_W-1:0] metric_t;
  typedef metric_t [GF_SIZE-1:0] dense_t;

  typedef struct packed {
    gf_t symbol;
    metric_t metric;
  } entry_t;

  // truncated message, smallest metric 0
  typedef struct packed {
    entry_t [LIST_LEN-1:0] entries;
    metric_t max;
  } list_t;

  // soft values of one codeword symbol with the polarity applied
  typedef struct packed {
    gf_t hard;
    logic [GF_BITS-1:0][MAG_W-1:0] magnitude;
  } soft_t;

  // one parity-check table entry
  typedef struct packed {
    logic [COL_W-1:0] column;
    gf_t coef;
    gf_t inverse;
  } table_entry_t;

  // per-edge context carried through the row pipeline
  typedef struct packed {
    logic [VAR_W-1:0] column;
    gf_t coef;
    gf_t inverse;
    logic second;
    logic [ROW_W-1:0] row;
  } edge_t;

  function automatic metric_t sat_add(metric_t a, metric_t b);
    logic [MET_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[MET_W] ? MET_MAX : sum[MET_W-1:0];
  endfunction

  function automatic gf_t gf_mul(gf_t a, gf_t b);
    logic [2*GF_BITS-2:0] product;
    product = '0;
    for (int unsigned i = 0; i < GF_BITS; i++) begin
      if (b[i]) begin
        product = product ^ ((2 * GF_BITS - 1)'(a) << i);
      end
    end
    for (int unsigned i = 2 * GF_BITS - 2; i >= GF_BITS; i--) begin
      if (product[i]) begin
        product = product ^ ((2 * GF_BITS - 1)'(GF_POLY) << (i - GF_BITS));
      end
    end
    return product[GF_BITS-1:0];
  endfunction

  // squaring is linear, so it costs only XORs
  function automatic gf_t gf_square(gf_t a);
    logic [2*GF_BITS-2:0] spread;
    spread = '0;
    for (int unsigned i = 0; i < GF_BITS; i++) begin
      spread[2*i] = a[i];
    end
    for (int unsigned i = 2 * GF_BITS - 2; i >= GF_BITS; i--) begin
      if (spread[i]) begin
        spread = spread ^ ((2 * GF_BITS - 1)'(GF_POLY) << (i - GF_BITS));
      end
    end
    return spread[GF_BITS-1:0];
  endfunction

  // a^62 = a^2 a^4 a^8 a^16 a^32, multiplied as a balanced tree
  function automatic gf_t gf_inv(gf_t a);
    gf_t [GF_BITS-1:0] power;
    power[0] = gf_square(a);
    for (int unsigned i = 1; i < GF_BITS - 1; i++) begin
      power[i] = gf_square(power[i-1]);
    end
    return gf_mul(gf_mul(gf_mul(power[0], power[1]), gf_mul(power[2], power[3])), power[4]);
  endfunction

  // the metric of symbol x is the sum of its two three-bit halves, each taken from eight partial sums
  function automatic dense_t intrinsic(soft_t received);
    logic [1:0][HALF_SIZE-1:0][HALF_SUM_W-1:0] half;
    dense_t dense;
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned j = 0; j < HALF_SIZE; j++) begin
        half[h][j] = '0;
        for (int unsigned b = 0; b < HALF_BITS; b++) begin
          if (j[b] != received.hard[h*HALF_BITS+b]) begin
            half[h][j] = half[h][j] + HALF_SUM_W'(received.magnitude[h*HALF_BITS+b]);
          end
        end
      end
    end
    for (int unsigned x = 0; x < GF_SIZE; x++) begin
      logic [MET_W:0] sum;
      sum = {1'b0, half[0][x%HALF_SIZE]} + {1'b0, half[1][x/HALF_SIZE]};
      dense[x] = sum[MET_W] ? MET_MAX : sum[MET_W-1:0];
    end
    return dense;
  endfunction

  function automatic metric_t list_default(metric_t max, logic [OFFSET_W-1:0] offset);
    return sat_add(max, metric_t'(offset));
  endfunction

  function automatic dense_t expand(list_t list, logic [OFFSET_W-1:0] offset);
    dense_t  dense;
    metric_t fill;
    fill = list_default(list.max, offset);
    for (int unsigned x = 0; x < GF_SIZE; x++) begin
      logic hit;
      metric_t value;
      hit   = 1'b0;
      value = '0;
      for (int unsigned i = 0; i < LIST_LEN; i++) begin
        if (list.entries[i].symbol == gf_t'(x)) begin
          hit   = 1'b1;
          value = value | list.entries[i].metric;
        end
      end
      dense[x] = hit ? value : fill;
    end
    return dense;
  endfunction

  // result[s] = value[s ^ shift], built as six levels of pair swaps
  function automatic dense_t xor_permute(dense_t value, gf_t shift);
    dense_t level;
    dense_t next;
    level = value;
    for (int unsigned b = 0; b < GF_BITS; b++) begin
      for (int unsigned s = 0; s < GF_SIZE; s++) begin
        next[s] = shift[b] ? level[s^(1<<b)] : level[s];
      end
      level = next;
    end
    return level;
  endfunction

endpackage
