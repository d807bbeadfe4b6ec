// ----------------------------------------------------------------------------
// eo_ram_tb.sv : macro RAM wrappers against a reference array
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module eo_ram_tb #(
    parameter int DEPTH  = 1024,
    parameter int WIDTH  = 300,
    parameter int CYCLES = 40000,
    parameter int SEED   = 1
);

  localparam int ADDR_W = $clog2(DEPTH);

  typedef logic [WIDTH-1:0] word_t;

  logic              clk;
  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] address;
  word_t             write_data;
  word_t             read_direct;
  word_t             read_falling;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = !clk;
  end

  // ==========================================================================
  // Wrappers
  // ==========================================================================
  // Both take the same accesses. One drives the macro pins from its inputs,
  // the other from its falling-edge register.

  eo_ram_sp #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .FALLING_INPUT(1'b0)
  ) u_direct (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .address   (address),
      .write_data(write_data),
      .read_data (read_direct)
  );

  eo_ram_sp #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .FALLING_INPUT(1'b1)
  ) u_falling (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .address   (address),
      .write_data(write_data),
      .read_data (read_falling)
  );

  // ==========================================================================
  // Stimulus and reference
  // ==========================================================================
  // Accesses are driven with nonblocking assignments after the rising edge,
  // as a unit's flops drive them, and are sampled at the next edge. The data
  // of a read is checked at the edge after that. Addresses fall in a window
  // of 64 rows that moves across every macro tile, so reads often hit recent
  // writes.

  typedef struct {
    bit                valid;
    logic [ADDR_W-1:0] address;
    word_t             value;
  } read_t;

  word_t reference[DEPTH];
  bit    written  [DEPTH];
  read_t issued;
  read_t sampled;
  int    checks;
  int    errors;
  int    writes;

  function automatic word_t random_word();
    word_t value = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      value = (value << 32) | word_t'($urandom());
    end
    return value;
  endfunction

  initial begin
    int                base;
    logic              next_enable;
    logic              next_write;
    logic [ADDR_W-1:0] next_address;
    word_t             next_data;

    void'($urandom(SEED));
    enable     = 1'b0;
    write      = 1'b0;
    address    = '0;
    write_data = '0;
    issued     = '{default: '0};
    sampled    = '{default: '0};
    checks     = 0;
    errors     = 0;
    writes     = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // Read sampled at the previous edge
      if (sampled.valid) begin
        checks++;
        if (read_direct !== sampled.value || read_falling !== sampled.value) begin
          errors++;
          if (errors <= 5) begin
            $display("ERROR cycle %0d: row %0d read %h (direct) and %h (falling), expected %h",
                     cycle, sampled.address, read_direct, read_falling, sampled.value);
          end
        end
      end
      sampled = issued;

      // Next access
      base         = (cycle / 500) * 64 % DEPTH;
      next_enable  = $urandom_range(9) < 7;
      next_address = ADDR_W'(base + $urandom_range(63));
      next_write   = !written[next_address] || $urandom_range(1) == 0;
      next_data    = random_word();
      issued       = '{next_enable && !next_write, next_address, reference[next_address]};
      if (next_enable && next_write) begin
        reference[next_address] = next_data;
        written[next_address]   = 1'b1;
        writes++;
      end
      enable     <= next_enable;
      write      <= next_write;
      address    <= next_address;
      write_data <= next_data;
    end

    if (checks == 0 || writes == 0) begin
      $display("FAIL ram: no read was checked");
    end else if (errors != 0) begin
      $display("FAIL ram: %0d of %0d reads wrong", errors, checks);
    end else begin
      $display("ram: %0d writes and %0d reads checked over %0d cycles", writes, checks, CYCLES);
      $display("PASS ram");
    end
    $finish;
  end

endmodule
