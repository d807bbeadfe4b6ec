// ----------------------------------------------------------------------------
// fakeram7_256x256.v : simulation model of the single-port RAM macro
// ----------------------------------------------------------------------------

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  reg [255:0] memory[0:255];

  // Read data after a write is left unknown, so a caller that relies on the
  // output holding through a write shows up in simulation
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= memory[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      memory[addr_in] <= wd_in;
      rd_out          <= {256{1'bx}};
    end else if (ce_in !== 1'b0) begin
      rd_out <= {256{1'bx}};
      if (we_in !== 1'b0) memory[addr_in] <= {256{1'bx}};
    end
  end

endmodule
