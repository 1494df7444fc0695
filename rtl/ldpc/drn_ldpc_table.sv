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

  logic [EDGES-1:0] written;
  logic [EDGES-1:0] second;
  logic [LDPC_N-1:0] seen_once;
  logic [LDPC_N-1:0] seen_twice;
  logic [ROW_W-1:0] row_of_first[LDPC_N];
  gf_t coef_of_first[LDPC_N];

  logic ram_re;
  logic [EDGE_W-1:0] ram_raddr;
  table_entry_t ram_rdata;

  // build pass
  logic reading;
  logic [EDGE_W-1:0] build_addr;
  logic build_check;
  logic [EDGE_W-1:0] check_addr;
  logic [VAR_W-1:0] check_column;
  logic build_last;
  logic build_finish;

  assign build_last   = build_addr == EDGE_W'(EDGES - 1);
  assign check_column = VAR_W'(ram_rdata.column);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      building     <= 1'b0;
      reading      <= 1'b0;
      build_addr   <= '0;
      build_check  <= 1'b0;
      check_addr   <= '0;
      build_done   <= 1'b0;
      build_finish <= 1'b0;
      build_error  <= 1'b0;
      seen_once    <= '0;
      seen_twice   <= '0;
      second       <= '0;
    end else begin
      build_done  <= 1'b0;
      build_check <= reading;
      check_addr  <= build_addr;

      // building covers the final tests too, so that no start lands on them
      if (build_done) begin
        building <= 1'b0;
      end

      if (build_start) begin
        building    <= 1'b1;
        reading     <= 1'b1;
        build_addr  <= '0;
        build_error <= 1'b0;
        seen_once   <= '0;
        seen_twice  <= '0;
      end else if (reading) begin
        build_addr <= build_addr + 1'b1;
        if (build_last) begin
          reading <= 1'b0;
        end
      end

      if (build_check) begin
        if (!written[check_addr] || seen_twice[check_column]) begin
          build_error <= 1'b1;
        end else if (seen_once[check_column]) begin
          seen_twice[check_column] <= 1'b1;
          second[check_addr] <= 1'b1;
        end else begin
          seen_once[check_column] <= 1'b1;
          second[check_addr] <= 1'b0;
        end
      end
      build_finish <= build_check && check_addr == EDGE_W'(EDGES - 1);

      // a column that never appeared twice is caught after the last entry
      if (build_finish) begin
        build_done <= 1'b1;
        if (!(&seen_twice)) begin
          build_error <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (build_check && written[check_addr] && !seen_once[check_column]) begin
      row_of_first[check_column]  <= ROW_W'(check_addr >> 2);
      coef_of_first[check_column] <= ram_rdata.coef;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (host_we) begin
      written[host_addr] <= 1'b1;
    end
  end

  // one read port, never shared in the same cycle
  assign ram_re = reading || edge_re || host_re;
  assign ram_raddr = reading ? build_addr : (edge_re ? edge_addr : host_addr);

  drn_ram_1r1w #(
      .T    (table_entry_t),
      .DEPTH(EDGES)
  ) u_ram (
      .clk  (clk),
      .we   (host_we),
      .waddr(host_addr),
      .wdata(host_wdata),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  logic [EDGE_W-1:0] edge_addr_q;

  always_ff @(posedge clk) begin
    if (edge_re) begin
      edge_addr_q <= edge_addr;
    end
  end

  assign host_column = ram_rdata.column;
  assign host_coef   = ram_rdata.coef;
  assign edge_entry  = ram_rdata;
  assign edge_second = second[edge_addr_q];
  assign first_row   = row_of_first[first_column];
  assign first_coef  = coef_of_first[first_column];

`ifndef SYNTHESIS
  a_port_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({reading, edge_re, host_re}))
  else $error("drn_ldpc_table: read port shared");
  a_no_write_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) host_we |-> !building && !edge_re)
  else $error("drn_ldpc_table: table written while in use");
  a_column_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_we |-> host_wdata.column < COL_W'(LDPC_N) && host_wdata.coef != '0)
  else $error("drn_ldpc_table: bad entry written");
  a_start_after_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_start |-> !building && !build_check && !build_finish && !build_done)
  else $error("drn_ldpc_table: check started on the tail of the previous one");
  a_read_in_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reading || build_check || build_finish || build_done) |-> building)
  else $error("drn_ldpc_table: check step outside the check");
`endif

endmodule
