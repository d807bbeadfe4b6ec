// ----------------------------------------------------------------------------
// eo_fa_playout_checker.sv : playout assertions
// ----------------------------------------------------------------------------

module eo_fa_playout_checker #(
    parameter  int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter  int BUFFER_WORDS = eo_fa_pkg::BUFFER_WORDS_DEFAULT,
    localparam int ROWS         = BUFFER_WORDS / eo_fa_pkg::LANES
) (
    input logic clk,
    input logic rst_n,

    // Settings and steps
    input logic [              CHANNELS-1:0] out_en,
    input logic [        eo_pkg::DATA_W-1:0] fill,
    input logic [              CHANNELS-1:0] tick,
    input logic                              load,
    input logic [  eo_fa_pkg::CHANNEL_W-1:0] load_channel,
    input logic [eo_fa_pkg::PHASE_INT_W-1:0] load_phase,
    input logic                              acquire,
    input logic [  eo_fa_pkg::CHANNEL_W-1:0] acquire_channel,
    input logic [ eo_fa_pkg::WORD_NUM_W-1:0] acquire_count,

    // Arbiter
    input logic [            CHANNELS-1:0]                            grant,
    input logic [            CHANNELS-1:0]                            pointer_mask_q,
    input logic [            CHANNELS-1:0][eo_fa_pkg::WORD_NUM_W-1:0] played,
    input logic [            CHANNELS-1:0][eo_fa_pkg::WORD_NUM_W-1:0] backlog,
    input logic [            CHANNELS-1:0]                            due,
    input logic                                                       picked,
    input logic [eo_fa_pkg::CHANNEL_W-1:0]                            picked_channel,

    // Buffer
    input logic                        sweeping_q,
    input logic [eo_fa_pkg::LANES-1:0] lane_write,

    // Client egress and events
    input logic                            cl_tx_valid,
    input logic [eo_fa_pkg::CHANNEL_W-1:0] cl_tx_channel,
    input logic [      eo_pkg::DATA_W-1:0] cl_tx_data,
    input logic                            cl_tx_fill,
    input logic [            CHANNELS-1:0] played_word,
    input logic [            CHANNELS-1:0] fill_lost,
    input logic [            CHANNELS-1:0] fill_underrun
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int POINTER_W = $clog2(CHANNELS);
  localparam int SWEEP_W = $clog2(ROWS + 1);

  // ==========================================================================
  // Reference pointer and pick
  // ==========================================================================

  logic [POINTER_W-1:0] pointer_q;
  logic [ CHANNELS-1:0] request;
  logic [ CHANNELS-1:0] reference_grant;

  assign request = due & out_en;

  always_comb begin
    reference_grant = '0;
    for (int step = CHANNELS - 1; step >= 0; step--) begin
      int channel;
      channel = (int'(pointer_q) + step) % CHANNELS;
      if (request[channel]) reference_grant = CHANNELS'(1) << channel;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pointer_q <= '0;
    else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (grant[channel]) pointer_q <= POINTER_W'((channel + 1) % CHANNELS);
      end
    end
  end

  // ==========================================================================
  // Previous cycles
  // ==========================================================================

  logic                                   past_valid_q;
  logic [   CHANNELS-1:0]                 past_grant_q;
  logic [   CHANNELS-1:0]                 past_out_en_q;
  logic [   CHANNELS-1:0]                 past_tick_q;
  logic                                   past_load_q;
  logic [  CHANNEL_W-1:0]                 past_load_channel_q;
  logic [PHASE_INT_W-1:0]                 past_load_phase_q;
  logic                                   past_acquire_q;
  logic [  CHANNEL_W-1:0]                 past_acquire_channel_q;
  logic [ WORD_NUM_W-1:0]                 past_acquire_count_q;
  logic [   CHANNELS-1:0][WORD_NUM_W-1:0] past_played_q;
  logic [   CHANNELS-1:0][WORD_NUM_W-1:0] past_backlog_q;
  logic [     DATA_W-1:0]                 past_fill_q;
  logic [   PLAY_PIN-1:0]                 pick_trail_q;
  logic [    SWEEP_W-1:0]                 sweep_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q   <= 1'b0;
      pick_trail_q   <= '0;
      sweep_cycles_q <= '0;
    end else begin
      past_valid_q <= 1'b1;
      pick_trail_q <= {pick_trail_q[PLAY_PIN-2:0], grant != '0};
      if (sweeping_q) sweep_cycles_q <= sweep_cycles_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    past_grant_q           <= grant;
    past_out_en_q          <= out_en;
    past_tick_q            <= tick;
    past_load_q            <= load;
    past_load_channel_q    <= load_channel;
    past_load_phase_q      <= load_phase;
    past_acquire_q         <= acquire;
    past_acquire_channel_q <= acquire_channel;
    past_acquire_count_q   <= acquire_count;
    past_played_q          <= played;
    past_backlog_q         <= backlog;
    past_fill_q            <= fill;
  end

  // ==========================================================================
  // Conditions
  // ==========================================================================

  logic grant_onehot;
  logic grant_requested;
  logic grant_round_robin;
  logic pointer_matches;
  logic due_matches;
  logic counts_step;
  logic pick_reported;
  logic event_matches;
  logic output_quiet;
  logic fill_matches;
  logic output_follows_pick;
  logic sweep_length;

  assign grant_onehot      = (grant & (grant - 1'b1)) == '0;
  assign grant_requested   = (grant & ~request) == '0;
  assign grant_round_robin = grant == reference_grant;

  // The mask holds the channels at or after the pointer, and may be empty
  // for pointer 0
  always_comb begin
    pointer_matches = pointer_q == '0 && pointer_mask_q == '0;
    if (pointer_mask_q == ~((CHANNELS'(1) << pointer_q) - 1'b1)) pointer_matches = 1'b1;
  end

  always_comb begin
    due_matches = 1'b1;
    counts_step = 1'b1;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic                  acquired_here;
      logic                  loaded_here;
      logic [WORD_NUM_W-1:0] stepped;
      acquired_here = past_acquire_q && past_acquire_channel_q == CHANNEL_W'(channel);
      loaded_here   = past_load_q && past_load_channel_q == CHANNEL_W'(channel);
      if (due[channel] != (!backlog[channel][WORD_NUM_W-1] && backlog[channel] != '0)) begin
        due_matches = 1'b0;
      end

      // Played count: an acquisition, or one step per pick
      if (acquired_here) begin
        if (played[channel] != past_acquire_count_q) counts_step = 1'b0;
      end else if (played[channel] != past_played_q[channel] +
                   WORD_NUM_W'(past_grant_q[channel])) begin
        counts_step = 1'b0;
      end

      // Backlog: held at 0, loaded, or one tick less one pick
      stepped = past_backlog_q[channel] + WORD_NUM_W'(past_tick_q[channel]) -
          WORD_NUM_W'(past_grant_q[channel]);
      if (acquired_here || !past_out_en_q[channel]) begin
        if (backlog[channel] != '0) counts_step = 1'b0;
      end else if (loaded_here) begin
        if (backlog[channel] != past_load_phase_q - played[channel]) counts_step = 1'b0;
      end else if (backlog[channel] != stepped) begin
        counts_step = 1'b0;
      end
    end
  end

  assign pick_reported = picked == (past_grant_q != '0) &&
      (!picked || past_grant_q == (CHANNELS'(1) << picked_channel));

  logic [CHANNELS-1:0] word_events;

  assign word_events = played_word | fill_lost | fill_underrun;
  assign event_matches = cl_tx_valid ?
      word_events == (CHANNELS'(1) << cl_tx_channel) && (played_word & fill_lost) == '0 &&
      (played_word & fill_underrun) == '0 && (fill_lost & fill_underrun) == '0 &&
      cl_tx_fill == (played_word == '0) : word_events == '0;

  assign output_quiet = cl_tx_valid || (cl_tx_channel == '0 && cl_tx_data == '0 && !cl_tx_fill);
  assign fill_matches = !cl_tx_fill || cl_tx_data == past_fill_q;
  assign output_follows_pick = cl_tx_valid == pick_trail_q[PLAY_PIN-1];

  // The sweep runs for the first ROWS cycles after rst_n, and a write of
  // the reassembler needs no sweep cycle of its own
  assign sweep_length = sweeping_q == (int'(sweep_cycles_q) < ROWS);

`ifndef FORMAL

  // ==========================================================================
  // Concurrent properties
  // ==========================================================================

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) grant_onehot);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant_requested);

  a_grant_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) grant_round_robin);

  a_pointer_matches :
  assert property (@(posedge clk) disable iff (!rst_n) pointer_matches);

  a_due_matches_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) due_matches);

  a_counts_step :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> counts_step);

  a_pick_reported :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> pick_reported);

  a_one_event_per_word :
  assert property (@(posedge clk) disable iff (!rst_n) event_matches);

  a_output_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) output_quiet);

  a_fill_word :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> fill_matches);

  a_output_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n) output_follows_pick);

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_length);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_pick_wraps :
  cover property (@(posedge clk) disable iff (!rst_n) grant[CHANNELS-1] && request[0]);
  c_lost :
  cover property (@(posedge clk) disable iff (!rst_n) fill_lost != '0);
  c_underrun :
  cover property (@(posedge clk) disable iff (!rst_n) fill_underrun != '0);
  c_write_in_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) sweeping_q && lane_write != '0);
  c_pick_with_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) acquire && (grant & (CHANNELS'(1) << acquire_channel)) != '0);

`else

  // ==========================================================================
  // Formal properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      a_grant_onehot : assert (grant_onehot);
      a_grant_requested : assert (grant_requested);
      a_grant_round_robin : assert (grant_round_robin);
      a_pointer_matches : assert (pointer_matches);
      a_due_matches_backlog : assert (due_matches);
      a_one_event_per_word : assert (event_matches);
      a_output_quiet : assert (output_quiet);
      a_output_follows_pick : assert (output_follows_pick);
      a_sweep_length : assert (sweep_length);
    end
    if (rst_n && past_valid_q) begin
      a_counts_step : assert (counts_step);
      a_pick_reported : assert (pick_reported);
      a_fill_word : assert (fill_matches);
    end
  end

`endif

endmodule

`ifndef SYNTHESIS
bind eo_fa_playout eo_fa_playout_checker #(
    .CHANNELS    (CHANNELS),
    .BUFFER_WORDS(BUFFER_WORDS)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .out_en         (config_regs.out_en),
    .fill           (config_regs.fill),
    .tick           (nco.tick),
    .load           (nco.load),
    .load_channel   (nco.load_channel),
    .load_phase     (nco.load_phase),
    .acquire        (play.acquire),
    .acquire_channel(play.acquire_channel),
    .acquire_count  (play.acquire_count),
    .grant          (grant),
    .pointer_mask_q (u_arbiter.pointer_mask_q),
    .played         (played),
    .backlog        (u_arbiter.backlog_q),
    .due            (u_arbiter.due_q),
    .picked         (play.picked),
    .picked_channel (play.picked_channel),
    .sweeping_q     (sweeping_q),
    .lane_write     (play.write),
    .cl_tx_valid    (cl_tx_valid),
    .cl_tx_channel  (cl_tx_channel),
    .cl_tx_data     (cl_tx_data),
    .cl_tx_fill     (cl_tx_fill),
    .played_word    (events.played_word),
    .fill_lost      (events.fill_lost),
    .fill_underrun  (events.fill_underrun)
);
`endif
