// ----------------------------------------------------------------------------
// eo_slot_spreader.sv : weighted permutations into shadow calendar rows
// ----------------------------------------------------------------------------

module eo_slot_spreader #(
    parameter int PORTS   = eo_pkg::NUM_PORTS,
    parameter int SLOTS   = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL = eo_pkg::CONTROL_PERIOD
) (
    input logic clk,
    input logic rst_n,

    eo_perm_if.sink          perm,
    eo_cal_write_if.spreader calendar
);
  import eo_pkg::*;
  import eo_spread_pkg::*;

  localparam int CAPACITY = SLOTS - SLOTS / CONTROL;

  // ==========================================================================
  // Spread table
  // ==========================================================================

  logic [SLOT_W-1:0] index_q;
  logic [SLOT_W-1:0] spread_row;

  if (SLOTS == SLOTS_PER_FRAME && CONTROL == CONTROL_PERIOD) begin : g_production
    localparam int TABLE_W = $clog2(SPREAD_ENTRIES);
    assign spread_row = (index_q < SLOT_W'(CAPACITY)) ? SPREAD_SLOT[TABLE_W'(index_q)] : '0;
  end else if (SLOTS == 16 && CONTROL == 8) begin : g_proof
    localparam int TABLE_W = $clog2(SPREAD_PROOF_ENTRIES);
    assign spread_row = (index_q < SLOT_W'(CAPACITY)) ? SPREAD_PROOF_SLOT[TABLE_W'(index_q)] : '0;
  end else begin : g_unsupported
    $error("eo_slot_spreader: no spread table for this frame size");
  end

  // ==========================================================================
  // Row sequence
  // ==========================================================================
  // index_q is the cumulative index n + t of the next row and offset_q is t,
  // the row within the permutation at the FIFO head.

  logic [SLOT_W-1:0] offset_q;
  logic              advance;
  logic              perm_last_row;
  logic              load;

  assign load          = !calendar.valid || calendar.ready;
  assign advance       = load && perm.valid && !perm.flush;
  assign perm_last_row = offset_q == SLOT_W'(perm.weight) - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || perm.flush) begin
      index_q  <= '0;
      offset_q <= '0;
    end else if (advance) begin
      index_q  <= index_q + 1'b1;
      offset_q <= perm_last_row ? '0 : offset_q + 1'b1;
    end
  end

  assign perm.ready = advance && perm_last_row;

  // ==========================================================================
  // Write register
  // ==========================================================================

  logic                    valid_q;
  logic                    final_q;
  logic       [SLOT_W-1:0] row_q;
  cal_entry_t [ PORTS-1:0] entry_q;

  // A flush drops only a row the store has taken, because the write
  // handshake must not withdraw a row that is waiting for ready. Such a row is
  // still written, but final_q is dropped at once, so it never counts as the
  // completion of the flushed run.
  always_ff @(posedge clk) begin
    if (!rst_n || (perm.flush && load)) valid_q <= 1'b0;
    else if (load) valid_q <= perm.valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || perm.flush) final_q <= 1'b0;
    else if (load) final_q <= perm.valid && index_q == SLOT_W'(CAPACITY - 1);
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      row_q <= spread_row;
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        entry_q[output_port].select   <= perm.select[output_port];
        entry_q[output_port].reserved <= offset_q < SLOT_W'(perm.count[output_port]);
      end
    end
  end

  assign calendar.valid = valid_q;
  assign calendar.row   = row_q;
  assign calendar.entry = entry_q;

  assign perm.idle      = !valid_q;
  assign perm.finished  = valid_q && calendar.ready && final_q && !perm.flush;

endmodule
