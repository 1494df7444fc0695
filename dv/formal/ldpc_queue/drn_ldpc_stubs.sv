// free outputs: the property never waits on the core or the table
module drn_ldpc_core
  import drn_pkg::*;
  import drn_ldpc_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    flush,
    input  logic                                    load_start,
    input  logic                                    polarity,
    input  logic                                    rsp_valid,
    input  logic         [ GF_BITS-1:0][SOFT_W-1:0] rsp_llr,
    output logic                                    load_done,
    input  logic                                    decode_start,
    input  logic         [  ITER_W-1:0]             limit,
    input  logic         [OFFSET_W-1:0]             offset,
    output logic                                    decode_done,
    output logic                                    converged,
    output logic         [  ITER_W-1:0]             iterations,
    output gf_t          [  LDPC_K-1:0]             decisions,
    output logic                                    edge_re,
    output logic         [  EDGE_W-1:0]             edge_addr,
    input  table_entry_t                            edge_entry,
    input  logic                                    edge_second,
    output logic         [   VAR_W-1:0]             first_column,
    input  logic         [   ROW_W-1:0]             first_row,
    input  gf_t                                     first_coef
);

endmodule

module drn_ldpc_table
  import drn_pkg::*;
  import drn_ldpc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      host_we,
    input  logic         [EDGE_W-1:0] host_addr,
    input  table_entry_t              host_wdata,
    input  logic                      host_re,
    output logic         [ COL_W-1:0] host_column,
    output gf_t                       host_coef,
    input  logic                      build_start,
    output logic                      building,
    output logic                      build_done,
    output logic                      build_error,
    input  logic                      edge_re,
    input  logic         [EDGE_W-1:0] edge_addr,
    output table_entry_t              edge_entry,
    output logic                      edge_second,
    input  logic         [ VAR_W-1:0] first_column,
    output logic         [ ROW_W-1:0] first_row,
    output gf_t                       first_coef
);

endmodule
