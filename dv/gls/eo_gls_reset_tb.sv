// ----------------------------------------------------------------------------
// eo_gls_reset_tb.sv : netlist reset from unknown state
// ----------------------------------------------------------------------------

`timescale 1ps / 1ps

module eo_gls_reset_tb #(
    parameter int PORTS        = 4,
    parameter int CHECK_CYCLES = 1000
);

  localparam int CLOCK_PERIOD = 2500;
  localparam int BEAT_W       = 256;
  localparam int ACCESS_LIMIT = 32;
  localparam int REPORT_LIMIT = 10;

  // ==========================================================================
  // Pins
  // ==========================================================================

  logic                    clk;
  logic                    rst_n;
  logic [       PORTS-1:0] rx_valid;
  logic [PORTS*BEAT_W-1:0] rx_data;
  logic [       PORTS-1:0] tx_valid;
  logic [PORTS*BEAT_W-1:0] tx_data;
  logic [            15:0] paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [            31:0] pwdata;
  logic [             3:0] pstrb;
  logic [             2:0] pprot;
  logic [            31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  eo_top u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .rx_valid(rx_valid),
      .rx_data (rx_data),
      .tx_valid(tx_valid),
      .tx_data (tx_data),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .irq     (irq)
  );

  // ==========================================================================
  // Output checks
  // ==========================================================================
  // Outputs are sampled at the falling edge, half a cycle after the flops
  // that drive them have settled.

  int  cycle;
  bit  checking;
  int  bad_cycles;
  int  reported;
  int  errors;

  task automatic report_unknown(string name, logic value);
    if (reported < REPORT_LIMIT) $display("cycle %0d: %s is %b", cycle, name, value);
    reported++;
  endtask

  always @(negedge clk) begin
    if (checking) begin
      bit bad;
      bad = 0;
      for (int p = 0; p < PORTS; p++) begin
        if ($isunknown(tx_valid[p])) begin
          report_unknown($sformatf("tx_valid[%0d]", p), tx_valid[p]);
          bad = 1;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (tx_valid[p] === 1'b0 && tx_data[p*BEAT_W+:BEAT_W] !== '0) begin
          if (reported < REPORT_LIMIT) begin
            $display("cycle %0d: tx_data[%0d] is not zero with tx_valid low", cycle, p);
          end
          reported++;
          bad = 1;
        end
      end
      if ($isunknown(irq)) begin
        report_unknown("irq", irq);
        bad = 1;
      end
      if ($isunknown(pready)) begin
        report_unknown("pready", pready);
        bad = 1;
      end
      if ($isunknown(pslverr)) begin
        report_unknown("pslverr", pslverr);
        bad = 1;
      end
      if (bad) bad_cycles++;
    end
  end

  // ==========================================================================
  // APB read
  // ==========================================================================

  task automatic apb_read(input logic [15:0] address, input logic [31:0] expected,
                          input string name);
    int waited;

    // Setup phase
    paddr   <= address;
    pwrite  <= 1'b0;
    psel    <= 1'b1;
    penable <= 1'b0;
    @(negedge clk);

    // Access phase, completing at the rising edge after pready
    penable <= 1'b1;
    waited = 0;
    #1;
    while (pready !== 1'b1 && waited < ACCESS_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (pready !== 1'b1) begin
      $display("FAIL read of %s at 0x%04h: no pready within %0d cycles", name, address,
               ACCESS_LIMIT);
      errors++;
    end else if (pslverr !== 1'b0 || prdata !== expected) begin
      $display("FAIL read of %s at 0x%04h: pslverr %b prdata 0x%08h, expected 0x%08h", name,
               address, pslverr, prdata, expected);
      errors++;
    end else begin
      $display("read of %s at 0x%04h: 0x%08h", name, address, prdata);
    end
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    @(negedge clk);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // A reset of 0 cycles never asserts rst_n, which must leave unknown
  // outputs and so shows that the check can fail.

  int reset_cycles;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    cycle      = 0;
    checking   = 0;
    bad_cycles = 0;
    reported   = 0;
    errors     = 0;

    // Idle inputs, reset asserted from time zero
    rst_n    = (reset_cycles > 0) ? 1'b0 : 1'b1;
    rx_valid = '0;
    rx_data  = '0;
    paddr    = '0;
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    pwdata   = '0;
    pstrb    = '0;
    pprot    = '0;

    // Release after reset_cycles rising edges
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_n    = 1'b1;
    cycle    = 0;
    checking = 1;

    // Idle, then registers that reset to known values
    repeat (CHECK_CYCLES / 2) @(negedge clk);
    apb_read(16'h0000, 32'h454F_0100, "ID");
    apb_read(16'h0070, 32'h0000_0000, "INT_STATUS");
    apb_read(16'h2000, 32'h0000_0000, "COUNTER[0][0]");
    repeat (CHECK_CYCLES / 2) @(negedge clk);
    checking = 0;

    // Verdict
    if (bad_cycles > 0) begin
      $display("FAIL reset %0d: outputs unknown or wrong in %0d of %0d cycles after reset",
               reset_cycles, bad_cycles, cycle);
    end else if (errors > 0) begin
      $display("FAIL reset %0d: %0d register reads wrong", reset_cycles, errors);
    end else begin
      $display("PASS reset %0d: control outputs known and idle tx_data zero in all %0d cycles",
               reset_cycles, cycle);
    end
    $finish(0);
  end

endmodule
