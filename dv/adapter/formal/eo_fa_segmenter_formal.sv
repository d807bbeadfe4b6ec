// ----------------------------------------------------------------------------
// eo_fa_segmenter_formal.sv : segmenter take and cell delivery proof wrapper
// ----------------------------------------------------------------------------

`ifdef FORMAL

module eo_fa_segmenter_formal #(
    parameter int CHANNELS = 4,
    parameter int BEATS    = 2,
    parameter int SLOTS    = 16,
    parameter int CONTROL  = 8
) (
    input logic clk,

    // Transmit timer loads, lock and enables
    input logic                                                     tx_load,
    input logic [eo_pkg::FRAME_W+$clog2(SLOTS)+eo_pkg::CYCLE_W-1:0] tx_value,
    input logic                                                     locked,
    input logic [                            eo_fa_pkg::PLANES-1:0] tx_en,
    input logic [                                     CHANNELS-1:0] in_en,

    // Ingress map row
    input logic                                          row_valid,
    input eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0] row_entry,

    // Words accepted by the ingress buffer, words that it returns outside
    // the cycles of the contract, and best-effort offers
    input logic [         CHANNELS-1:0]                            accept,
    input logic [eo_fa_pkg::PLANES-1:0][ eo_fa_pkg::CHANNEL_W-1:0] noise_channel,
    input logic [eo_fa_pkg::PLANES-1:0][eo_fa_pkg::WORD_NUM_W-1:0] noise_number,
    input logic [eo_fa_pkg::PLANES-1:0]                            be_cell_valid
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int WORDS = BEATS - 1;
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int TIMER_W = FRAME_W + SLOT_BITS + CYCLE_W;
  localparam int REGION = LANES;
  localparam int TAKE_TO_CELL = -TX_TAKE;
  localparam int WORDS_AGE = TX_WORDS_PLANE0 - TX_TAKE;
  localparam int AGE_W = 4;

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
  eo_fa_map_row_if ingress_row ();
  eo_fa_take_if #(
      .CHANNELS(CHANNELS),
      .BEATS   (BEATS)
  ) takes ();
  eo_fa_event_if #(.CHANNELS(CHANNELS)) events ();

  logic                           be_announce_valid;
  logic [FRAME_W-1:0]             be_announce_frame;
  logic [ SLOT_W-1:0]             be_announce_slot;
  logic [ PLANES-1:0]             be_announce_reserved;
  logic [ PLANES-1:0]             be_announce_active;
  logic [ PLANES-1:0]             fab_tx_valid;
  logic [ PLANES-1:0][DATA_W-1:0] fab_tx_data;

  eo_fa_segmenter #(
      .CHANNELS(CHANNELS),
      .BEATS   (BEATS),
      .SLOTS   (SLOTS),
      .CONTROL (CONTROL)
  ) u_segmenter (
      .clk                 (clk),
      .rst_n               (rst_n),
      .timer               (timer),
      .config_regs         (config_regs),
      .row                 (ingress_row),
      .takes               (takes),
      .events              (events),
      .be_announce_valid   (be_announce_valid),
      .be_announce_frame   (be_announce_frame),
      .be_announce_slot    (be_announce_slot),
      .be_announce_reserved(be_announce_reserved),
      .be_announce_active  (be_announce_active),
      .be_request_valid    ('0),
      .be_request_port     ('0),
      .be_request_count    ('0),
      .be_credit_valid     ('0),
      .be_credit_count     ('0),
      .be_cell_valid       (be_cell_valid),
      .be_cell_tag         ('0),
      .be_cell_data        ('0),
      .fab_tx_valid        (fab_tx_valid),
      .fab_tx_data         (fab_tx_data)
  );

  // ==========================================================================
  // Transmit timer and settings
  // ==========================================================================
  // The transmit timer counts from zero after reset and is loaded with free
  // values. The connection tags only fill header fields, so they are zero.

  logic [TIMER_W-1:0] tx_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) tx_count_q <= '0;
    else if (tx_load) tx_count_q <= tx_value;
    else tx_count_q <= tx_count_q + 1'b1;
  end

  assign timer.tx_cycle       = tx_count_q[CYCLE_W-1:0];
  assign timer.tx_slot        = SLOT_W'(tx_count_q[CYCLE_W+:SLOT_BITS]);
  assign timer.tx_frame       = tx_count_q[TIMER_W-1-:FRAME_W];
  assign timer.tx_load        = rst_n && tx_load;
  assign timer.locked         = locked;

  assign config_regs.in_en    = in_en;
  assign config_regs.tx_en    = tx_en;
  assign config_regs.conn_tag = '0;

  assign ingress_row.valid    = row_valid;
  assign ingress_row.entry    = row_entry;

  // A reserved entry names a channel below CHANNELS, and an unreserved entry
  // is zero
  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      assume (row_entry[plane].reserved ? int'(row_entry[plane].channel) < CHANNELS :
              row_entry[plane].channel == '0);
    end
  end

  // ==========================================================================
  // Ingress buffer
  // ==========================================================================
  // The contract that the buffer proof asserts: at most one word is accepted
  // per cycle, only with IN_EN set and the level below the region. The level
  // is R - W, where takes raise W from the cycle after the take and every
  // cycle with IN_EN clear sets W to R. Plane 0 words in T - 2 and plane 1
  // words in T - 1 are those of the take, and the words are free otherwise.

  word_t [CHANNELS-1:0]            received_q;
  word_t [CHANNELS-1:0]            sent_q;
  word_t [CHANNELS-1:0]            level;
  word_t [CHANNELS-1:0]            past_level;
  logic  [CHANNELS-1:0][WORDS_W:0] taken;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      level[channel] = received_q[channel] - sent_q[channel];
      taken[channel] = '0;
      for (int plane = 0; plane < PLANES; plane++) begin
        if (takes.take[plane] && int'(takes.channel[plane]) == channel) begin
          taken[channel] = taken[channel] + (WORDS_W + 1)'(takes.count[plane]);
        end
      end
      if (accept[channel]) assume (rst_n && in_en[channel] && level[channel] < word_t'(REGION));
      takes.level[channel]    = LEVEL_W'(level[channel]);
      takes.received[channel] = received_q[channel];
      takes.arrival[channel]  = '0;
      takes.ts_valid[channel] = level[channel] != '0;
    end
    assume ((accept & (accept - 1'b1)) == '0);
  end

  always_ff @(posedge clk) begin
    past_level <= level;
    if (!rst_n) begin
      received_q <= '0;
      sent_q     <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        received_q[channel] <= received_q[channel] + word_t'(accept[channel]);
        if (!in_en[channel]) sent_q[channel] <= received_q[channel];
        else sent_q[channel] <= sent_q[channel] + word_t'(taken[channel]);
      end
    end
  end

  // ==========================================================================
  // Takes in flight
  // ==========================================================================
  // Each plane keeps its last take with the cycles since it. A take of
  // cycle T - 8 belongs to the cell of cycle T, and a transmit timer load
  // from the take on abandons the slot, whose words are then lost.

  take_t [  PLANES-1:0]            take_q;
  logic  [  PLANES-1:0][AGE_W-1:0] age_q;
  logic  [   AGE_W-1:0]            gap_q;
  logic  [  PLANES-1:0]            alive_q;
  logic  [  PLANES-1:0]            pending;
  logic  [  PLANES-1:0]            beat_due_q;
  take_t [  PLANES-1:0]            beat_take_q;
  logic  [  PLANES-1:0]            shared_take;
  word_t [  PLANES-1:0]            expected_first;
  word_t [  PLANES-1:0]            available;
  logic  [CHANNELS-1:0]            past_in_en;

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      shared_take[plane] = plane == 1 && takes.take[0] && takes.channel[0] == takes.channel[1];
      expected_first[plane] = sent_q[takes.channel[plane]] +
          (shared_take[plane] ? word_t'(takes.count[0]) : '0);
      available[plane] = past_level[takes.channel[plane]] -
          (shared_take[plane] ? word_t'(takes.count[0]) : '0);
      pending[plane] = alive_q[plane] && int'(age_q[plane]) == TAKE_TO_CELL;
    end
  end

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_words
    assign takes.words[plane] = int'(age_q[plane]) == WORDS_AGE + plane ? take_word(
        take_q[plane]
    ) : client_word(
        noise_channel[plane], noise_number[plane]
    );
  end

  adapt_header_t [PLANES-1:0] adapt;
  header_t       [PLANES-1:0] header;

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      header[plane] = header_t'(fab_tx_data[plane][DATA_W-1-:HEADER_W]);
      adapt[plane]  = adapt_header_t'(fab_tx_data[plane][HEADER_W-1:0]);
    end
  end

  logic cell_cycle;

  assign cell_cycle = rst_n && timer.tx_cycle == '0;

  always_ff @(posedge clk) begin
    past_in_en <= in_en;
    if (!rst_n) gap_q <= '1;
    else if (takes.take != '0) gap_q <= AGE_W'(1);
    else if (gap_q != '1) gap_q <= gap_q + 1'b1;
    for (int plane = 0; plane < PLANES; plane++) begin
      if (!rst_n) begin
        take_q[plane]  <= '0;
        age_q[plane]   <= '1;
        alive_q[plane] <= 1'b0;
      end else begin
        if (takes.take[plane]) begin
          take_q[plane] <= '{
              channel: takes.channel[plane],
              count: takes.count[plane],
              first: takes.first_word[plane]
          };
          age_q[plane] <= AGE_W'(1);
        end else if (age_q[plane] != '1) begin
          age_q[plane] <= age_q[plane] + 1'b1;
        end
        if (timer.tx_load) alive_q[plane] <= 1'b0;
        else if (takes.take[plane]) alive_q[plane] <= 1'b1;
      end
      beat_due_q[plane]  <= rst_n && !timer.tx_load && cell_cycle && pending[plane];
      beat_take_q[plane] <= take_q[plane];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (past_valid) begin
      // Takes: at least one slot apart, plane 0 first, each from the next
      // word of a channel whose IN_EN was set in the cycle before, of
      // min(BEATS - 1, level) words
      if (takes.take != '0) assert (int'(gap_q) >= CYCLES_PER_SLOT);
      for (int plane = 0; plane < PLANES; plane++) begin
        if (takes.take[plane]) begin
          assert (int'(takes.channel[plane]) < CHANNELS);
          assert (past_in_en[takes.channel[plane]]);
          assert (takes.first_word[plane] == expected_first[plane]);
          assert (word_t'(takes.count[plane]) ==
                  (available[plane] < word_t'(WORDS) ? available[plane] : word_t'(WORDS)));
        end
      end

      // Every take leaves in the TDM cell of its slot, and no other TDM cell
      // leaves
      for (int plane = 0; plane < PLANES; plane++) begin
        if (cell_cycle) begin
          if (pending[plane]) begin
            assert (fab_tx_valid[plane] && header[plane].cell_type == CELL_TDM);
            assert (adapt[plane].words == take_q[plane].count);
            assert (adapt[plane].sent == take_q[plane].first + word_t'(take_q[plane].count));
          end else begin
            assert (!fab_tx_valid[plane] || header[plane].cell_type != CELL_TDM);
          end
        end

        // Beat 1 carries the take's word, or zero
        if (beat_due_q[plane]) begin
          assert (fab_tx_valid[plane]);
          assert (fab_tx_data[plane] == take_word(beat_take_q[plane]));
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // A word in a cell, and two planes taking from one channel in one slot
  always_ff @(posedge clk) begin
    if (past_valid) begin
      cover (beat_due_q[0] && beat_take_q[0].count != '0);
      cover (beat_due_q[1] && beat_take_q[1].count != '0 &&
             beat_take_q[0].channel == beat_take_q[1].channel);
    end
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================
  // These tie the segmenter's slot stages to the takes, so that k-induction
  // closes. A load kills every stage, and the stages refill one slot at a
  // time, so a take comes at least two slots after a load.

  localparam int SINCE_W = 5;

  logic [SINCE_W-1:0] since_load_q;
  logic               past_tx_load;

  always_ff @(posedge clk) begin
    past_tx_load <= timer.tx_load;
    if (!rst_n || timer.tx_load) since_load_q <= '0;
    else if (since_load_q != '1) since_load_q <= since_load_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (past_valid) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        assert (u_segmenter.sent_q[channel] == sent_q[channel]);
        assert (level[channel] <= word_t'(REGION));
      end
      assert (gap_q == (age_q[0] < age_q[1] ? age_q[0] : age_q[1]));
      if (u_segmenter.wait_q.alive) assert (since_load_q >= SINCE_W'(1) + timer.tx_cycle);
      if (u_segmenter.form_q.alive) assert (since_load_q >= SINCE_W'(9) + timer.tx_cycle);
      if (takes.take != '0) assert (timer.tx_cycle == '0 && !past_tx_load);
      for (int plane = 0; plane < PLANES; plane++) begin
        if (alive_q[plane] && age_q[plane] != '1) begin
          assert (timer.tx_cycle == age_q[plane][CYCLE_W-1:0]);
        end
        if (timer.tx_cycle != '0) begin
          assert ((u_segmenter.cell_alive_q && u_segmenter.cell_q[plane].tdm) ==
                  (alive_q[plane] && age_q[plane] == AGE_W'(timer.tx_cycle)));
        end else begin
          assert (takes.take[plane] == (u_segmenter.cell_alive_q && u_segmenter.cell_q[plane].tdm));
          assert ((u_segmenter.beat_alive_q && u_segmenter.beat_tdm_q[plane]) == pending[plane]);
        end
        if (alive_q[plane] && timer.tx_cycle != '0 && age_q[plane] == AGE_W'(timer.tx_cycle)) begin
          assert (u_segmenter.cell_q[plane].count == take_q[plane].count);
          assert (CHANNEL_W'(u_segmenter.cell_q[plane].channel) == take_q[plane].channel);
          assert (u_segmenter.cell_q[plane].sent == take_q[plane].first +
                  word_t'(take_q[plane].count));
        end
        if (alive_q[plane] && int'(age_q[plane]) >= TAKE_TO_CELL - 1 + plane &&
            int'(age_q[plane]) <= TAKE_TO_CELL) begin
          assert (u_segmenter.words_q[plane] == take_word(take_q[plane]));
        end
      end
    end
  end

endmodule

`endif
