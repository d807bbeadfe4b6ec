// ----------------------------------------------------------------------------
// eo_fa_csr_formal.sv : register block proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_fa_csr_formal #(
    parameter int CHANNELS     = 4,
    parameter int BEATS        = 2,
    parameter int SLOTS        = 16,
    parameter int CONTROL      = 8,
    parameter int BUFFER_WORDS = 32
) (
    input logic clk,

    // APB master choices, taken when an access starts
    input logic        start,
    input logic        write,
    input logic [15:0] address,
    input logic [31:0] data,
    input logic [ 3:0] strobe,

    // Slot map answers
    input logic                                             ctrl_error,
    input logic                                             row_ack,
    input eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0]    row_entry,
    input logic                                             active_valid,
    input logic                                             shadow_valid,
    input logic                                             armed,
    input logic                                             draining,
    input logic                                             switch_done,
    input logic                                             switch_missed,
    input logic                                             lock_loss,

    // Events
    input logic [eo_fa_pkg::PLANES-1:0] rx_good,
    input logic [eo_fa_pkg::PLANES-1:0] rx_crc_error,
    input logic [eo_fa_pkg::PLANES-1:0] rx_drop,
    input logic [eo_fa_pkg::PLANES-1:0] delineation_loss,
    input logic [eo_fa_pkg::PLANES-1:0] skew_early,
    input logic [eo_fa_pkg::PLANES-1:0] skew_late,
    input logic [eo_fa_pkg::PLANES-1:0] unreserved,
    input logic [eo_fa_pkg::PLANES-1:0] tx_tdm,
    input logic [eo_fa_pkg::PLANES-1:0] tx_be,
    input logic [eo_fa_pkg::PLANES-1:0] tx_idle,

    input logic [CHANNELS-1:0]                                in_word,
    input logic [CHANNELS-1:0]                                in_drop,
    input logic [CHANNELS-1:0]                                in_overflow,
    input logic [CHANNELS-1:0][                          1:0] cells_sent,
    input logic [CHANNELS-1:0]                                cells_received,
    input logic [CHANNELS-1:0]                                drop_disabled,
    input logic [CHANNELS-1:0]                                drop_tag,
    input logic [CHANNELS-1:0]                                drop_adapt,
    input logic [CHANNELS-1:0][eo_fa_pkg::EVENT_COUNT_W-1:0] duplicate,
    input logic [CHANNELS-1:0][eo_fa_pkg::EVENT_COUNT_W-1:0] out_overflow,
    input logic [CHANNELS-1:0][eo_fa_pkg::EVENT_COUNT_W-1:0] late,
    input logic [CHANNELS-1:0]                                played_word,
    input logic [CHANNELS-1:0]                                fill_lost,
    input logic [CHANNELS-1:0]                                fill_underrun,
    input logic [CHANNELS-1:0]                                acquisition,
    input logic [CHANNELS-1:0]                                unlock
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  // ==========================================================================
  // Reset and APB master
  // ==========================================================================
  // Reset is held in the first cycle only. An access holds its address and
  // data from its setup cycle until it completes.

  logic        rst_n = 1'b0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (psel && penable && pready) begin
      psel    <= 1'b0;
      penable <= 1'b0;
    end else if (psel) begin
      penable <= 1'b1;
    end else if (start) begin
      psel   <= 1'b1;
      pwrite <= write;
      paddr  <= address;
      pwdata <= data;
      pstrb  <= write ? strobe : 4'h0;
    end
  end

  // ==========================================================================
  // Design and neighbours
  // ==========================================================================

  eo_fa_timer_if timer ();
  eo_fa_rx_header_if headers ();
  eo_fa_map_host_if maps ();
  eo_fa_take_if #(
      .CHANNELS(CHANNELS),
      .BEATS   (BEATS)
  ) takes ();
  eo_fa_play_write_if #(
      .CHANNELS(CHANNELS),
      .ROW_W   ($clog2(BUFFER_WORDS / LANES))
  ) play ();
  eo_fa_config_if #(.CHANNELS(CHANNELS)) config_regs ();
  eo_fa_dpll_host_if #(.CHANNELS(CHANNELS)) dpll ();
  eo_fa_event_if #(.CHANNELS(CHANNELS)) events ();

  eo_fa_csr #(
      .CHANNELS    (CHANNELS),
      .BEATS       (BEATS),
      .SLOTS       (SLOTS),
      .CONTROL     (CONTROL),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_csr (
      .clk        (clk),
      .rst_n      (rst_n),
      .paddr      (paddr),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (3'b000),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .timer      (timer),
      .headers    (headers),
      .config_regs(config_regs),
      .maps       (maps),
      .dpll       (dpll),
      .events     (events),
      .levels     (takes),
      .counts     (play)
  );

  // The slot maps answer a switch request in the next cycle and a row
  // request when they choose
  logic ctrl_ack_q = 1'b0;

  always_ff @(posedge clk) ctrl_ack_q <= rst_n && maps.ctrl_req;

  assign maps.ctrl_ack           = ctrl_ack_q;
  assign maps.ctrl_error         = ctrl_error;
  assign maps.ack                = maps.req && row_ack;
  assign maps.error              = 1'b0;
  assign maps.read_entry         = row_entry;
  assign maps.switch_frame       = '0;
  assign maps.active_valid       = active_valid;
  assign maps.active_bank        = 1'b0;
  assign maps.egress_active_bank = 1'b0;
  assign maps.shadow_valid       = shadow_valid;
  assign maps.armed              = armed;
  assign maps.draining           = draining;
  assign maps.switch_done        = switch_done;
  assign maps.switch_missed      = switch_missed;

  assign timer.cycle             = '0;
  assign timer.slot              = '0;
  assign timer.frame             = '0;
  assign timer.next_cycle        = '0;
  assign timer.next_slot         = '0;
  assign timer.next_frame        = '0;
  assign timer.local_time        = '0;
  assign timer.load              = 1'b0;
  assign timer.tx_cycle          = '0;
  assign timer.tx_slot           = '0;
  assign timer.tx_frame          = '0;
  assign timer.tx_next_cycle     = '0;
  assign timer.tx_next_slot      = '0;
  assign timer.tx_next_frame     = '0;
  assign timer.tx_load           = 1'b0;
  assign timer.locked            = 1'b0;
  assign timer.mismatches        = '0;
  assign timer.lock_loss         = lock_loss;

  assign headers.valid           = '0;
  assign headers.frame           = '0;
  assign headers.slot            = '0;
  assign headers.offset          = '0;
  assign headers.sync            = '0;

  assign dpll.frequency          = '0;
  assign dpll.locked             = '0;
  assign dpll.holdover           = '0;
  assign dpll.unlock             = unlock;

  assign takes.level             = '0;
  assign play.expected           = '0;
  assign play.played             = '0;

  assign events.rx_good          = rx_good;
  assign events.rx_crc_error     = rx_crc_error;
  assign events.rx_drop          = rx_drop;
  assign events.delineation_loss = delineation_loss;
  assign events.skew_early       = skew_early;
  assign events.skew_late        = skew_late;
  assign events.unreserved       = unreserved;
  assign events.tx_tdm           = tx_tdm;
  assign events.tx_be            = tx_be;
  assign events.tx_idle          = tx_idle;
  assign events.in_word          = in_word;
  assign events.in_drop          = in_drop;
  assign events.in_overflow      = in_overflow;
  assign events.cells_sent       = cells_sent;
  assign events.cells_received   = cells_received;
  assign events.drop_disabled    = drop_disabled;
  assign events.drop_tag         = drop_tag;
  assign events.drop_adapt       = drop_adapt;
  assign events.duplicate        = duplicate;
  assign events.out_overflow     = out_overflow;
  assign events.late             = late;
  assign events.played_word      = played_word;
  assign events.fill_lost        = fill_lost;
  assign events.fill_underrun    = fill_underrun;
  assign events.acquisition      = acquisition;
  assign events.acquired         = '0;

  // Cells sent carry at most one cell per plane
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      assume (cells_sent[channel] <= 2'd2);
    end
  end

  logic unused;
  assign unused = ^{irq, prdata, config_regs.fill, config_regs.conn_tag, config_regs.expect_tag,
                    dpll.delay, dpll.nominal, dpll.range, dpll.kp, dpll.ki};

endmodule

`endif
