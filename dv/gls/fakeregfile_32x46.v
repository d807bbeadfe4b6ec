// ----------------------------------------------------------------------------
// fakeregfile_32x46.v : simulation model of the 32 x 46 register file
// ----------------------------------------------------------------------------

module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [4:0]  raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [4:0]  waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  reg [45:0] memory[0:31];

  // Write port
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      memory[waddr_in] <= {46{1'bx}};
    end
  end

  // Read port
  // A read of the address written in the same cycle returns unknown data,
  // because the macro gives no order between its two ports
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if (wen_in !== 1'b0 && waddr_in === raddr_in) rdata_out <= {46{1'bx}};
      else rdata_out <= memory[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {46{1'bx}};
    end
  end

endmodule
