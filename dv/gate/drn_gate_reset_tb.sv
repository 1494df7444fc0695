`timescale 1ps / 1ps

module drn_gate_reset_tb;

  localparam int HALF_PERIOD = 815;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 64;
  localparam int NUM_OUTPUTS = 7;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;

  logic [ 3:0] in_i = '0;
  logic [ 3:0] in_q = '0;
  logic        in_valid = 1'b0;

  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  wire         pready;
  wire  [31:0] prdata;
  wire         pslverr;

  wire  [ 3:0] awid;
  wire  [39:0] awaddr;
  wire  [ 7:0] awlen;
  wire  [ 2:0] awsize;
  wire  [ 1:0] awburst;
  wire         awlock;
  wire  [ 3:0] awcache;
  wire  [ 2:0] awprot;
  wire         awvalid;
  logic        awready = 1'b0;
  wire  [63:0] wdata;
  wire  [ 7:0] wstrb;
  wire         wlast;
  wire         wvalid;
  logic        wready = 1'b0;
  logic [ 3:0] bid = '0;
  logic [ 1:0] bresp = '0;
  logic        bvalid = 1'b0;
  wire         bready;

  logic        event_in = 1'b0;
  wire         pps_out;
  wire         irq;

  drn_top_gate u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_i    (in_i),
      .in_q    (in_q),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .pready  (pready),
      .prdata  (prdata),
      .pslverr (pslverr),
      .awid    (awid),
      .awaddr  (awaddr),
      .awlen   (awlen),
      .awsize  (awsize),
      .awburst (awburst),
      .awlock  (awlock),
      .awcache (awcache),
      .awprot  (awprot),
      .awvalid (awvalid),
      .awready (awready),
      .wdata   (wdata),
      .wstrb   (wstrb),
      .wlast   (wlast),
      .wvalid  (wvalid),
      .wready  (wready),
      .bid     (bid),
      .bresp   (bresp),
      .bvalid  (bvalid),
      .bready  (bready),
      .event_in(event_in),
      .pps_out (pps_out),
      .irq     (irq)
  );

  always #HALF_PERIOD clk = ~clk;

  // control outputs, checked from the last reset cycle on
  wire [NUM_OUTPUTS-1:0] controls = {pready, pslverr, awvalid, wvalid, bready, irq, pps_out};
  string names[NUM_OUTPUTS] = '{
      "pready",
      "pslverr",
      "awvalid",
      "wvalid",
      "bready",
      "irq",
      "pps_out"
  };
  int unknown_cycles[NUM_OUTPUTS];
  int first_unknown[NUM_OUTPUTS];

  task automatic check_controls(input int cycle);
    for (int i = 0; i < NUM_OUTPUTS; i++) begin
      if (controls[NUM_OUTPUTS-1-i] !== 1'b0 && controls[NUM_OUTPUTS-1-i] !== 1'b1) begin
        if (unknown_cycles[i] == 0) begin
          first_unknown[i] = cycle;
        end
        unknown_cycles[i]++;
      end
    end
  endtask

  int passed;
  int failed;

  initial begin
    passed = 0;
    failed = 0;
    for (int i = 0; i < NUM_OUTPUTS; i++) begin
      unknown_cycles[i] = 0;
    end

    // every flop and macro word starts unknown
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    check_controls(0);

    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_controls(cycle);
    end

    for (int i = 0; i < NUM_OUTPUTS; i++) begin
      if (unknown_cycles[i] == 0) begin
        $display("PASS %s known", names[i]);
        passed++;
      end else begin
        $display("FAIL %s unknown in %0d of %0d cycles, first at cycle %0d after reset", names[i],
                 unknown_cycles[i], CHECK_CYCLES + 1, first_unknown[i]);
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
