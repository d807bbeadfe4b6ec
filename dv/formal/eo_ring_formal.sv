// ----------------------------------------------------------------------------
// eo_ring_formal.sv : grant ring entry proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_ring_formal #(
    parameter int PORTS = 4
) (
    input logic clk,

    // Scheduler writes and grant lead
    input logic                                          write_valid,
    input logic [         PORTS-1:0]                     write_grant,
    input logic [         PORTS-1:0][eo_pkg::PORT_W-1:0] write_select,
    input logic [        eo_pkg::LEAD_W-1:0]             grant_lead,

    // Watched entry, held constant
    input logic [eo_pkg::RING_W-1:0] watch_entry
);
  import eo_pkg::*;

  localparam int POSITION_W = RING_W + 2;
  localparam int ENTRY_W = PORTS * (1 + PORT_W);

  localparam logic [CYCLE_W-1:0] WRITE_CYCLE = CYCLE_W'(5);
  localparam logic [CYCLE_W-1:0] READ_CYCLE = CYCLE_W'(2);
  localparam int READ_BEHIND = 4;
  localparam int WRITE_AHEAD = 2;

  typedef logic [POSITION_W-1:0] position_t;

  // ==========================================================================
  // Reset and timer
  // ==========================================================================
  // Reset is held in the first cycle only. Positions are kept modulo four
  // times the ring, enough to tell the slots that share an entry apart.

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic [CYCLE_W-1:0] cycle_q;
  position_t          position_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q    <= '0;
      position_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (cycle_q == CYCLE_W'(CYCLES_PER_SLOT - 1)) position_q <= position_q + 1'b1;
    end
  end

  // ==========================================================================
  // Ring accesses
  // ==========================================================================
  // The scheduler writes entry t in cycle 5 of slot t - G - 2, and the
  // crossbar reads it in cycle 2 of slot t + 4. G may change only while the
  // watched entry holds no grant, which the register block gives by refusing
  // GRANT_LEAD while any entry holds one.

  logic              watched_held;
  logic [LEAD_W-1:0] past_lead;
  logic [RING_W-1:0] past_watch;
  logic              write;
  position_t         write_slot;
  position_t         read_slot;

  always_ff @(posedge clk) begin
    past_lead  <= grant_lead;
    past_watch <= watch_entry;
  end

  always_comb begin
    assume (grant_lead >= LEAD_W'(GRANT_LEAD_MIN) && grant_lead <= LEAD_W'(GRANT_LEAD_MAX));
    if (rst_n) assume (watch_entry == past_watch);
    if (rst_n && watched_held) assume (grant_lead == past_lead);
  end

  assign write      = rst_n && write_valid && cycle_q == WRITE_CYCLE;
  assign write_slot = position_q + position_t'(grant_lead) + position_t'(WRITE_AHEAD);
  assign read_slot  = position_q - position_t'(READ_BEHIND);

  eo_ring_if #(.PORTS(PORTS)) ring ();

  logic ring_empty;
  logic read_hit;

  assign ring.read   = rst_n && cycle_q == READ_CYCLE;
  assign ring.index  = read_slot[RING_W-1:0];
  assign ring.refund = '0;

  eo_sched_ring #(
      .PORTS(PORTS)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .write       (write),
      .write_index (write_slot[RING_W-1:0]),
      .write_grant (write_grant),
      .write_select(write_select),
      .ring        (ring),
      .empty       (ring_empty),
      .read_hit    (read_hit)
  );

  // ==========================================================================
  // Watched entry model
  // ==========================================================================
  // The model holds the last grants written to the watched entry since its
  // last read, with the slot they were written for.

  logic                         watched_write;
  logic                         watched_read;
  logic [PORTS-1:0]             model_valid_q;
  logic [PORTS-1:0][PORT_W-1:0] model_select_q;
  position_t                    model_slot_q;

  assign watched_write = write && write_grant != '0 && write_slot[RING_W-1:0] == watch_entry;
  assign watched_read  = ring.read && ring.index == watch_entry;
  assign watched_held  = model_valid_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_valid_q <= '0;
    end else if (watched_write) begin
      model_valid_q <= write_grant;
    end else if (watched_read) begin
      model_valid_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (watched_write) begin
      model_select_q <= write_select;
      model_slot_q   <= write_slot;
    end
  end

  logic                         returned_q;
  logic [PORTS-1:0]             expected_valid_q;
  logic [PORTS-1:0][PORT_W-1:0] expected_select_q;
  position_t                    expected_slot_q;
  position_t                    read_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returned_q <= 1'b0;
    end else begin
      returned_q <= watched_read;
    end
  end

  always_ff @(posedge clk) begin
    expected_valid_q  <= model_valid_q;
    expected_select_q <= model_select_q;
    expected_slot_q   <= model_slot_q;
    read_slot_q       <= read_slot;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The same checks as a_ring_single and a_ring_read of the ring checker,
  // for the watched entry, and the slot of the grants read.

  logic read_match;

  always_comb begin
    read_match = ring.grant_valid == expected_valid_q && read_hit == (expected_valid_q != '0);
    for (int port = 0; port < PORTS; port++) begin
      if (expected_valid_q[port] && ring.grant_select[port] != expected_select_q[port]) begin
        read_match = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && watched_write && !watched_read) begin
      a_ring_single : assert (!watched_held);
    end
    if (rst_n && returned_q) begin
      a_ring_read : assert (read_match);
      if (expected_valid_q != '0) a_ring_slot : assert (expected_slot_q == read_slot_q);
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // The watched entry holds a grant only for a slot between the oldest slot
  // not yet read and the newest slot written, and the RAM and occupancy bit
  // agree with the model.

  position_t          oldest_slot;
  position_t          newest_slot;
  logic [ENTRY_W-1:0] stored;
  logic [ENTRY_W-1:0] returned;
  logic               window_held;
  logic               entry_match;
  logic               return_match;

  assign oldest_slot = position_q -
      position_t'(cycle_q > READ_CYCLE ? READ_BEHIND - 1 : READ_BEHIND);
  assign newest_slot = position_q + position_t'(grant_lead) +
      position_t'(cycle_q > WRITE_CYCLE ? WRITE_AHEAD : WRITE_AHEAD - 1);
  assign stored = u_ring.u_entries.memory[watch_entry];
  assign returned = u_ring.u_entries.read_data;

  assign window_held = !watched_held || (model_slot_q[RING_W-1:0] == watch_entry &&
      model_slot_q - oldest_slot <= newest_slot - oldest_slot);

  always_comb begin
    entry_match = u_ring.occupied_q[watch_entry] == watched_held;
    if (watched_held && stored[ENTRY_W-1-:PORTS] != model_valid_q) entry_match = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      if (model_valid_q[port] && stored[port*PORT_W+:PORT_W] != model_select_q[port]) begin
        entry_match = 1'b0;
      end
    end
  end

  always_comb begin
    return_match = u_ring.read_q == (cycle_q == READ_CYCLE + 1'b1) &&
        returned_q == (u_ring.read_q && read_slot_q[RING_W-1:0] == watch_entry);
    if (returned_q) begin
      if (read_slot_q != position_q - position_t'(READ_BEHIND) ||
          u_ring.read_occupied_q != (expected_valid_q != '0)) begin
        return_match = 1'b0;
      end
      if (expected_valid_q != '0 && returned[ENTRY_W-1-:PORTS] != expected_valid_q) begin
        return_match = 1'b0;
      end
      for (int port = 0; port < PORTS; port++) begin
        if (expected_valid_q[port] &&
            returned[port*PORT_W+:PORT_W] != expected_select_q[port]) begin
          return_match = 1'b0;
        end
      end
      if (expected_valid_q != '0 && expected_slot_q != read_slot_q) return_match = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      i_ring_window : assert (window_held);
      i_ring_entry : assert (entry_match);
      i_ring_return : assert (return_match);
    end
  end

endmodule

`endif
