// ----------------------------------------------------------------------------
// eo_fa_reassembler_checker.sv : reassembler assertions
// ----------------------------------------------------------------------------

module eo_fa_reassembler_checker #(
    parameter  int CHANNELS = eo_fa_pkg::NUM_CHANNELS,
    parameter  int BEATS    = eo_pkg::BEATS_PER_CELL,
    localparam int WORDS    = BEATS - 1
) (
    input logic clk,
    input logic rst_n,

    // Inputs of the unit
    input logic                            cell_first,
    input logic                            timer_load,
    input logic [            CHANNELS-1:0] out_en,
    input logic                            reacquire,
    input logic [eo_fa_pkg::CHANNEL_W-1:0] reacquire_channel,

    // Check
    input logic                             check_valid_q,
    input logic                             check_ts_valid,
    input logic [   eo_fa_pkg::WORDS_W-1:0] check_count,
    input logic [eo_fa_pkg::WORD_NUM_W-1:0] check_sent,
    input logic [             CHANNELS-1:0] check_select_q,
    input logic                             check_cell,
    input logic                             check_unreserved,
    input logic                             check_disabled,
    input logic                             check_tag_bad,
    input logic                             check_adapt_bad,
    input logic                             check_accepted,
    input logic                             check_acquire,
    input logic                             check_expected_update,
    input logic [                WORDS-1:0] word_duplicate,
    input logic [                WORDS-1:0] word_late,
    input logic [                WORDS-1:0] word_overflow,
    input logic [                WORDS-1:0] word_write,

    // Channel state
    input logic [CHANNELS-1:0][  eo_fa_pkg::WORD_NUM_W-1:0] expected,
    input logic [CHANNELS-1:0]                              acquired,
    input logic [CHANNELS-1:0][eo_fa_pkg::GENERATION_W-1:0] generation,

    // Outputs
    input logic [eo_fa_pkg::LANES-1:0] lane_write,
    input logic                        acquire,
    input logic                        sample_valid,
    input logic                        sample_acquire,
    input logic [        CHANNELS-1:0] cells_received,
    input logic [        CHANNELS-1:0] drop_disabled,
    input logic [        CHANNELS-1:0] drop_tag,
    input logic [        CHANNELS-1:0] drop_adapt
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int CHECK_FIRST = EG_CHECK_PLANE0 - RX_CELL;
  localparam int CHECK_LAST = EG_CHECK_PLANE1 - RX_CELL;

  // ==========================================================================
  // Previous cycles
  // ==========================================================================

  logic                                    past_valid_q;
  logic [CHECK_LAST-1:0]                   first_trail_q;
  logic [  CHANNELS-1:0]                   past_select_q;
  logic                                    past_accepted_q;
  logic                                    past_acquire_q;
  logic                                    past_sample_q;
  logic                                    past_update_q;
  logic [WORD_NUM_W-1:0]                   past_sent_q;
  logic [     LANES-1:0]                   past_write_count_q;
  logic                                    past_timer_load_q;
  logic [  CHANNELS-1:0]                   past_out_en_q;
  logic                                    past_reacquire_q;
  logic [ CHANNEL_W-1:0]                   past_reacquire_channel_q;
  logic [  CHANNELS-1:0][  WORD_NUM_W-1:0] past_expected_q;
  logic [  CHANNELS-1:0]                   past_acquired_q;
  logic [  CHANNELS-1:0][GENERATION_W-1:0] past_generation_q;
  logic [     LANES-1:0]                   write_count;
  logic [     LANES-1:0]                   lane_write_count;

  always_comb begin
    write_count      = '0;
    lane_write_count = '0;
    for (int word = 0; word < WORDS; word++) write_count = write_count + LANES'(word_write[word]);
    for (int lane = 0; lane < LANES; lane++) begin
      lane_write_count = lane_write_count + LANES'(lane_write[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q  <= 1'b0;
      first_trail_q <= '0;
    end else begin
      past_valid_q  <= 1'b1;
      first_trail_q <= {first_trail_q[CHECK_LAST-2:0], cell_first};
    end
  end

  always_ff @(posedge clk) begin
    past_select_q            <= check_select_q;
    past_accepted_q          <= check_accepted;
    past_acquire_q           <= check_acquire;
    past_sample_q            <= check_accepted && check_ts_valid;
    past_update_q            <= check_expected_update;
    past_sent_q              <= check_sent;
    past_write_count_q       <= write_count;
    past_timer_load_q        <= timer_load;
    past_out_en_q            <= out_en;
    past_reacquire_q         <= reacquire;
    past_reacquire_channel_q <= reacquire_channel;
    past_expected_q          <= expected;
    past_acquired_q          <= acquired;
    past_generation_q        <= generation;
  end

  // ==========================================================================
  // Conditions
  // ==========================================================================

  logic check_schedule;
  logic one_outcome;
  logic words_accounted;
  logic lanes_written;
  logic sample_follows;
  logic state_steps;
  logic events_one_channel;

  assign check_schedule = check_valid_q ==
      (first_trail_q[CHECK_FIRST-1] || first_trail_q[CHECK_LAST-1]);

  logic [4:0] outcomes;

  assign outcomes = {
    check_unreserved, check_disabled, check_tag_bad, check_adapt_bad, check_accepted
  };
  assign one_outcome = check_cell ? outcomes != '0 && (outcomes & (outcomes - 1'b1)) == '0 :
      outcomes == '0;

  // Every word of an accepted cell has exactly one outcome, and an acquiring
  // cell writes them all
  always_comb begin
    words_accounted = !check_acquire || check_accepted;
    for (int word = 0; word < WORDS; word++) begin
      logic [3:0] outcome;
      outcome = {word_duplicate[word], word_late[word], word_overflow[word], word_write[word]};
      if (check_accepted && word < int'(check_count)) begin
        if (outcome == '0 || (outcome & (outcome - 1'b1)) != '0) words_accounted = 1'b0;
        if (check_acquire && !word_write[word]) words_accounted = 1'b0;
      end else if (outcome != '0) begin
        words_accounted = 1'b0;
      end
    end
  end

  always_comb begin
    lanes_written = 1'b1;
    if (lane_write_count != past_write_count_q) lanes_written = 1'b0;
  end

  assign sample_follows = sample_valid == past_sample_q && sample_acquire == past_acquire_q &&
      (!acquire || check_accepted && check_ts_valid);

  // E moves only to W of the check ahead of it, acquisition rises only by an
  // acquisition, every loss cause clears it, and the generation steps by
  // one per acquisition and per loss
  always_comb begin
    state_steps = 1'b1;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic                    hit;
      logic                    reacquired;
      logic                    held;
      logic                    lose;
      logic [GENERATION_W-1:0] step;
      hit        = past_acquire_q && past_select_q[channel];
      reacquired = past_reacquire_q && past_reacquire_channel_q == CHANNEL_W'(channel) && !hit;
      held       = past_acquired_q[channel] || hit;
      lose       = !past_out_en_q[channel] || past_timer_load_q || reacquired;
      step       = generation[channel] - past_generation_q[channel];
      if (past_update_q && past_select_q[channel]) begin
        if (expected[channel] != past_sent_q) state_steps = 1'b0;
      end else if (expected[channel] != past_expected_q[channel]) begin
        state_steps = 1'b0;
      end
      if (acquired[channel] != (held && !lose)) state_steps = 1'b0;
      if (step != GENERATION_W'(hit) + GENERATION_W'(held && lose)) state_steps = 1'b0;
    end
  end

  logic [CHANNELS-1:0] cell_events;

  assign cell_events = cells_received | drop_disabled | drop_tag | drop_adapt;
  assign events_one_channel = (cell_events & (cell_events - 1'b1)) == '0 &&
      (cells_received & drop_disabled) == '0 && (cells_received & drop_tag) == '0 &&
      (cells_received & drop_adapt) == '0;

`ifndef FORMAL

  // ==========================================================================
  // Concurrent properties
  // ==========================================================================

  a_check_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) check_schedule);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) one_outcome);

  a_words_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) words_accounted);

  a_lanes_written :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> lanes_written);

  a_write_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && lane_write != '0 |-> past_accepted_q);

  a_sample_follows :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> sample_follows);

  a_state_steps :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> state_steps);

  a_events_one_channel :
  assert property (@(posedge clk) disable iff (!rst_n) events_one_channel);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) check_acquire);
  c_acquire_in_load :
  cover property (@(posedge clk) disable iff (!rst_n) check_acquire && timer_load);
  c_full_cell :
  cover property (@(posedge clk) disable iff (!rst_n) check_accepted && int'(check_count) == WORDS);
  c_mixed_words :
  cover property (@(posedge clk) disable iff (!rst_n) word_duplicate != '0 && word_write != '0);

`else

  // ==========================================================================
  // Formal properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      a_check_schedule : assert (check_schedule);
      a_one_outcome : assert (one_outcome);
      a_words_accounted : assert (words_accounted);
      a_events_one_channel : assert (events_one_channel);
    end
    if (rst_n && past_valid_q) begin
      a_lanes_written : assert (lanes_written);
      a_write_after_accept : assert (lane_write == '0 || past_accepted_q);
      a_sample_follows : assert (sample_follows);
      a_state_steps : assert (state_steps);
    end
  end

`endif

endmodule

`ifndef SYNTHESIS
bind eo_fa_reassembler eo_fa_reassembler_checker #(
    .CHANNELS(CHANNELS),
    .BEATS   (BEATS)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cell_first           (cells.first),
    .timer_load           (timer.load),
    .out_en               (config_regs.out_en),
    .reacquire            (samples.reacquire),
    .reacquire_channel    (samples.reacquire_channel),
    .check_valid_q        (check_valid_q),
    .check_ts_valid       (check_cell_q.ts_valid),
    .check_count          (check_cell_q.count),
    .check_sent           (check_cell_q.sent),
    .check_select_q       (check_select_q),
    .check_cell           (check_cell),
    .check_unreserved     (check_unreserved),
    .check_disabled       (check_disabled),
    .check_tag_bad        (check_tag_bad),
    .check_adapt_bad      (check_adapt_bad),
    .check_accepted       (check_accepted),
    .check_acquire        (check_acquire),
    .check_expected_update(check_expected_update),
    .word_duplicate       (word_duplicate),
    .word_late            (word_late),
    .word_overflow        (word_overflow),
    .word_write           (word_write),
    .expected             (expected_q),
    .acquired             (acquired_q),
    .generation           (generation_q),
    .lane_write           (play.write),
    .acquire              (play.acquire),
    .sample_valid         (samples.valid),
    .sample_acquire       (samples.acquire),
    .cells_received       (events.cells_received),
    .drop_disabled        (events.drop_disabled),
    .drop_tag             (events.drop_tag),
    .drop_adapt           (events.drop_adapt)
);
`endif
