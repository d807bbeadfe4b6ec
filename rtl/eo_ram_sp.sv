// ----------------------------------------------------------------------------
// eo_ram_sp.sv : single-port RAM wrapper
// ----------------------------------------------------------------------------
// One access per cycle, read data one cycle after the address. Synthesis with
// EO_ASAP7_MACROS maps arrays over 4,096 bits onto fakeram7_256x256 tiles.
// Contents are never reset.

module eo_ram_sp #(
    parameter  int DEPTH         = 1024,
    parameter  int WIDTH         = 192,
    parameter  bit FALLING_INPUT = 1'b0,
    localparam int ADDR_W        = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // Macro selection
`ifdef EO_ASAP7_MACROS
  localparam bit MACROS = DEPTH * WIDTH > 4096;
`else
  localparam bit MACROS = 1'b0;
`endif

  // The array stays at module level, where the proofs read it, and is left
  // unused when macros hold the data.
  logic [WIDTH-1:0] memory[DEPTH];

  if (MACROS) begin : g_macro
    localparam int TILE_DEPTH = 256;
    localparam int TILE_WIDTH = 256;
    localparam int ROW_TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COL_TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;

    logic [COL_TILES*TILE_WIDTH-1:0]                           padded_write;
    logic [           ROW_TILES-1:0][COL_TILES*TILE_WIDTH-1:0] tile_read;
    logic [           ROW_SEL_W-1:0]                           row_select_q;

    logic                                                      macro_enable;
    logic                                                      macro_write;
    logic [              ADDR_W-1:0]                           macro_address;
    logic [               WIDTH-1:0]                           macro_write_data;

    // Falling-edge input register
    // The macros take their clock well after the flops around them, so a
    // path into a macro pin needs hold buffers that detailed routing can
    // undo. With FALLING_INPUT the inputs are registered on the falling edge,
    // which gives hold half a period, and the macros still sample them at
    // the same rising edge.
    if (FALLING_INPUT) begin : g_falling
      always_ff @(negedge clk) begin
        macro_enable     <= enable;
        macro_write      <= write;
        macro_address    <= address;
        macro_write_data <= write_data;
      end
    end else begin : g_direct
      assign macro_enable     = enable;
      assign macro_write      = write;
      assign macro_address    = address;
      assign macro_write_data = write_data;
    end

    assign padded_write = (COL_TILES * TILE_WIDTH)'(macro_write_data);

    for (genvar row_tile = 0; row_tile < ROW_TILES; row_tile++) begin : g_row
      logic tile_enable;
      if (ROW_TILES > 1) begin : g_decode
        assign tile_enable = macro_enable && (macro_address[ADDR_W-1:8] == row_tile);
      end else begin : g_single
        assign tile_enable = macro_enable;
      end
      for (genvar col_tile = 0; col_tile < COL_TILES; col_tile++) begin : g_col
`ifdef EO_ASAP7_MACROS
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (tile_enable),
            .we_in  (macro_write),
            .addr_in(macro_address[7:0]),
            .wd_in  (padded_write[col_tile*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (tile_read[row_tile][col_tile*TILE_WIDTH+:TILE_WIDTH])
        );
`endif
      end
    end

    always_ff @(posedge clk) begin
      if (enable) row_select_q <= (ROW_TILES > 1) ? ROW_SEL_W'(address >> 8) : '0;
    end

    assign read_data = WIDTH'(tile_read[row_select_q]);
  end else begin : g_flops

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) memory[address] <= write_data;
        else read_data <= memory[address];
      end
    end

  end

endmodule
