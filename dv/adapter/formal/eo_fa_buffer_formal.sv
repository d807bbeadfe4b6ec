// ----------------------------------------------------------------------------
// eo_fa_buffer_formal.sv : ingress buffer word delivery proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_fa_buffer_formal #(
    parameter int CHANNELS     = 4,
    parameter int BEATS        = 2,
    parameter int SLOTS        = 16,
    parameter int BUFFER_WORDS = 32
) (
    input logic clk,

    // Enables and client words
    input logic [            CHANNELS-1:0] in_en,
    input logic                            cl_rx_valid,
    input logic [eo_fa_pkg::CHANNEL_W-1:0] cl_rx_channel,

    // Takes of the segmenter
    input logic [eo_fa_pkg::PLANES-1:0]                           take,
    input logic [eo_fa_pkg::PLANES-1:0][eo_fa_pkg::CHANNEL_W-1:0] take_channel,
    input logic [eo_fa_pkg::PLANES-1:0][  eo_fa_pkg::WORDS_W-1:0] take_count
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int WORDS = BEATS - 1;
  localparam int ROWS = BUFFER_WORDS / LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int INDEX_W = $clog2(CHANNELS);
  localparam int LANE_W = $clog2(LANES);
  localparam int REGION = LANES;
  localparam int AGE_W = 4;
  localparam int TAKE_GAP = CYCLES_PER_SLOT;
  localparam int WORDS_AGE = TX_WORDS_PLANE0 - TX_TAKE;

  typedef logic [WORD_NUM_W-1:0] word_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [WORDS_W-1:0]   count;
    word_t                first;
  } take_t;

  // A client word carries its own word number and channel in its low bits
  function automatic logic [DATA_W-1:0] client_word(input logic [CHANNEL_W-1:0] channel,
                                                    input word_t number);
    return DATA_W'({channel, number});
  endfunction

  // Words of a take, zero beyond its count
  function automatic logic [DATA_W-1:0] take_word(input take_t take);
    return take.count != '0 ? client_word(take.channel, take.first) : '0;
  endfunction

  // ==========================================================================
  // Reset and design
  // ==========================================================================
  // Reset is held in the first cycle only.

  logic rst_n = 1'b0;
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    rst_n      <= 1'b1;
    past_valid <= rst_n;
  end

  eo_fa_timer_if timer ();
  eo_fa_config_if #(.CHANNELS(CHANNELS)) config_regs ();
  eo_fa_take_if #(
      .CHANNELS(CHANNELS),
      .BEATS   (BEATS)
  ) takes ();
  eo_fa_event_if #(.CHANNELS(CHANNELS)) events ();

  logic [DATA_W-1:0] cl_rx_data;

  eo_fa_ingress #(
      .CHANNELS    (CHANNELS),
      .BEATS       (BEATS),
      .SLOTS       (SLOTS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .timer        (timer),
      .config_regs  (config_regs),
      .cl_rx_valid  (cl_rx_valid),
      .cl_rx_channel(cl_rx_channel),
      .cl_rx_data   (cl_rx_data),
      .takes        (takes),
      .events       (events)
  );

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Regions are one row each and never move. The local time only fills TS.

  logic [CHANNELS-1:0][BASE_W-1:0] in_base_q;

  always_ff @(posedge clk) in_base_q <= in_base_q;

  assign timer.local_time    = '0;
  assign config_regs.in_en   = in_en;
  assign config_regs.in_base = in_base_q;
  assign config_regs.in_size = '0;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      assume (int'(in_base_q[channel]) < ROWS);
      for (int other = 0; other < channel; other++) begin
        assume (in_base_q[channel] != in_base_q[other]);
      end
    end
  end

  // ==========================================================================
  // Reference counts
  // ==========================================================================
  // Sections 6.2 to 6.4: a word at the pins in cycle n is accepted in n + 1
  // when IN_EN is set and the level is below the region, and becomes word
  // R. Takes raise W from the cycle after the take, and every cycle with
  // IN_EN clear sets W to R. The level is R - W.

  logic                            pin_valid_q;
  logic  [ INDEX_W-1:0]            pin_channel_q;
  word_t [CHANNELS-1:0]            received_q;
  word_t [CHANNELS-1:0]            sent_q;
  word_t [CHANNELS-1:0]            level;
  word_t [CHANNELS-1:0]            past_level;
  logic  [CHANNELS-1:0]            accept;
  logic  [CHANNELS-1:0][WORDS_W:0] taken;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      level[channel] = received_q[channel] - sent_q[channel];
      accept[channel] = pin_valid_q && int'(pin_channel_q) == channel && in_en[channel] &&
          level[channel] < word_t'(REGION);
      taken[channel] = '0;
      for (int plane = 0; plane < PLANES; plane++) begin
        if (take[plane] && int'(take_channel[plane]) == channel) begin
          taken[channel] = taken[channel] + (WORDS_W + 1)'(take_count[plane]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    past_level <= level;
    if (!rst_n) begin
      pin_valid_q <= 1'b0;
      received_q  <= '0;
      sent_q      <= '0;
    end else begin
      pin_valid_q   <= cl_rx_valid && int'(cl_rx_channel) < CHANNELS;
      pin_channel_q <= INDEX_W'(cl_rx_channel);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        received_q[channel] <= received_q[channel] + word_t'(accept[channel]);
        if (!in_en[channel]) sent_q[channel] <= received_q[channel];
        else sent_q[channel] <= sent_q[channel] + word_t'(taken[channel]);
      end
    end
  end

  // Each client word carries the number it takes if it is accepted
  always_comb begin
    word_t number;
    number = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (int'(cl_rx_channel) == channel) number = received_q[channel] + word_t'(accept[channel]);
    end
    cl_rx_data = client_word(cl_rx_channel, number);
  end

  // ==========================================================================
  // Takes
  // ==========================================================================
  // The contract that the segmenter proof asserts: takes of both planes come
  // in one cycle, at least one slot apart, for channels whose IN_EN was set
  // in the cycle before. Each starts at the channel's W, plane 1 after the
  // words of plane 0 on a shared channel, and takes at most the words that
  // the level of the cycle before holds.

  take_t [  PLANES-1:0]            take_q;
  logic  [  PLANES-1:0][AGE_W-1:0] age_q;
  logic  [   AGE_W-1:0]            gap_q;
  logic  [CHANNELS-1:0]            past_in_en;
  logic  [  PLANES-1:0]            shared_take;
  word_t [  PLANES-1:0]            first;
  word_t [  PLANES-1:0]            available;

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      shared_take[plane] = plane == 1 && take[0] && take_channel[0] == take_channel[1];
      first[plane] = sent_q[take_channel[plane]] +
          (shared_take[plane] ? word_t'(take_count[0]) : '0);
      available[plane] = past_level[take_channel[plane]] -
          (shared_take[plane] ? word_t'(take_count[0]) : '0);
    end
  end

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_take
    assign takes.take[plane]       = take[plane];
    assign takes.channel[plane]    = take_channel[plane];
    assign takes.count[plane]      = take_count[plane];
    assign takes.first_word[plane] = first[plane];
  end

  always_ff @(posedge clk) begin
    past_in_en <= in_en;
    if (!rst_n) begin
      gap_q <= '1;
    end else if (take != '0) begin
      gap_q <= AGE_W'(1);
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
    for (int plane = 0; plane < PLANES; plane++) begin
      if (!rst_n) begin
        take_q[plane] <= '0;
        age_q[plane]  <= '1;
      end else if (take[plane]) begin
        take_q[plane] <= '{
            channel: take_channel[plane],
            count: take_count[plane],
            first: first[plane]
        };
        age_q[plane] <= AGE_W'(1);
      end else if (age_q[plane] != '1) begin
        age_q[plane] <= age_q[plane] + 1'b1;
      end
    end
  end

  always_comb begin
    if (!rst_n || !past_valid) assume (take == '0);
    if (take != '0) assume (int'(gap_q) >= TAKE_GAP);
    for (int plane = 0; plane < PLANES; plane++) begin
      if (take[plane]) begin
        assume (int'(take_channel[plane]) < CHANNELS);
        assume (past_in_en[take_channel[plane]]);
        assume (word_t'(take_count[plane]) <= available[plane]);
        assume (int'(take_count[plane]) <= WORDS);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (past_valid) begin
      // Acceptance and counts of section 6
      assert (events.in_word == accept);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        assert (takes.received[channel] == received_q[channel]);
        assert (word_t'(takes.level[channel]) == level[channel]);
      end

      // Plane 0 words in T - 2 and plane 1 words in T - 1 are the words of
      // the take, zero beyond its count
      for (int plane = 0; plane < PLANES; plane++) begin
        if (int'(age_q[plane]) == WORDS_AGE + plane) begin
          assert (takes.words[plane] == take_word(take_q[plane]));
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // A word returned, and two planes taking from one channel
  always_ff @(posedge clk) begin
    if (past_valid) begin
      cover (int'(age_q[0]) == WORDS_AGE && take_q[0].count != '0);
      cover (int'(age_q[1]) == WORDS_AGE + 1 && take_q[1].count != '0 &&
             take_q[0].channel == take_q[1].channel && age_q[0] == age_q[1]);
    end
  end

endmodule

`endif
