module drn_host_apb
  import drn_pkg::*;
#(
    parameter int unsigned TIMEOUT = 16
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic         [           15:0] paddr,
    input  logic         [           31:0] pwdata,
    input  logic         [            3:0] pstrb,
    output logic                           pready,
    output logic         [           31:0] prdata,
    output logic                           pslverr,
    output drn_reg_req_t [NUM_REGIONS-1:0] reg_req,
    input  drn_reg_rsp_t [NUM_REGIONS-1:0] reg_rsp,
    output logic                           timeout_event
);

  localparam int unsigned REGION_W = 4;
  localparam int unsigned TIMER_W = $clog2(TIMEOUT + 1);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_DONE
  } apb_state_e;

  apb_state_e state;
  logic [REGION_W-1:0] region;
  logic [REGION_W-1:0] region_q;
  logic [NUM_REGIONS-1:0] pending;
  logic write_q;
  logic [REG_ADDR_W-1:0] addr_q;
  logic [31:0] wdata_q;
  logic [TIMER_W-1:0] timer;
  logic refuse;
  drn_reg_rsp_t answer;

  // the transfer is taken in its setup phase, or in the access phase when setup fell in reset
  assign region = paddr[15:12];
  assign refuse = (32'(region) >= NUM_REGIONS) || (pwrite && pstrb != 4'hF);
  assign answer = reg_rsp[region_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= APB_IDLE;
      region_q <= '0;
      pending <= '0;
      write_q <= 1'b0;
      addr_q <= '0;
      wdata_q <= '0;
      timer <= '0;
      pready <= 1'b0;
      prdata <= '0;
      pslverr <= 1'b0;
      timeout_event <= 1'b0;
    end else begin
      timeout_event <= 1'b0;
      unique case (state)
        APB_IDLE: begin
          if (psel) begin
            region_q <= region;
            write_q <= pwrite;
            addr_q <= {paddr[REG_ADDR_W-1:2], 2'b00};
            wdata_q <= pwdata;
            timer <= '0;
            if (refuse) begin
              state   <= APB_DONE;
              pready  <= 1'b1;
              prdata  <= '0;
              pslverr <= 1'b1;
            end else begin
              state   <= APB_WAIT;
              pending <= NUM_REGIONS'(1) << region;
            end
          end
        end
        APB_WAIT: begin
          if (answer.ready) begin
            state   <= APB_DONE;
            pending <= '0;
            pready  <= 1'b1;
            prdata  <= write_q ? '0 : answer.rdata;
            pslverr <= answer.error;
          end else if (timer == TIMER_W'(TIMEOUT - 1)) begin
            state <= APB_DONE;
            pending <= '0;
            pready <= 1'b1;
            prdata <= '0;
            pslverr <= 1'b1;
            timeout_event <= 1'b1;
          end else begin
            timer <= timer + 1'b1;
          end
        end
        APB_DONE: begin
          state   <= APB_IDLE;
          pready  <= 1'b0;
          prdata  <= '0;
          pslverr <= 1'b0;
        end
        default: state <= APB_IDLE;
      endcase
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
      reg_req[r] = '{valid: pending[r], write: write_q, addr: addr_q, wdata: wdata_q};
    end
  end

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("drn_host_apb: pready during reset");
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("drn_host_apb: pready outside an access phase");
  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("drn_host_apb: pready held for more than one cycle");
  a_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pending))
  else $error("drn_host_apb: more than one region addressed");
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      |pending && !answer.ready && state == APB_WAIT && timer != TIMER_W'(TIMEOUT - 1)
      |=> $stable(
      pending
  ) && $stable(
      addr_q
  ) && $stable(
      wdata_q
  ) && $stable(
      write_q
  ))
  else $error("drn_host_apb: register request changed before its answer");
  a_unit_answers_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !timeout_event)
  else $warning("drn_host_apb: region %0d did not answer within %0d cycles", region_q, TIMEOUT);
  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pready |=> psel && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("drn_host_apb: APB master changed a transfer before pready");
`endif

endmodule
