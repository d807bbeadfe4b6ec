// ----------------------------------------------------------------------------
// eo_fa_playout.sv : playout buffer, picks and client egress words
// ----------------------------------------------------------------------------

module eo_fa_playout #(
    parameter int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter int BUFFER_WORDS = eo_fa_pkg::BUFFER_WORDS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Settings, NCO steps and reassembler writes
    eo_fa_config_if.unit        config_regs,
    eo_fa_nco_if.playout        nco,
    eo_fa_play_write_if.playout play,
    eo_fa_event_if.playout      events,

    // Client egress
    output logic                            cl_tx_valid,
    output logic [eo_fa_pkg::CHANNEL_W-1:0] cl_tx_channel,
    output logic [      eo_pkg::DATA_W-1:0] cl_tx_data,
    output logic                            cl_tx_fill
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int ROWS = BUFFER_WORDS / LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int LANE_W = $clog2(LANES);
  localparam int ENTRY_W = 1 + PLAY_TAG_W + DATA_W;

  if (CHANNELS < 2 || CHANNELS > 2 ** CHANNEL_W || ROWS < 2 || ROWS != 2 ** ROW_W ||
      ROW_W > BASE_W) begin : g_bad_size
    $error("eo_fa_playout: CHANNELS or BUFFER_WORDS out of range");
  end

  typedef struct packed {
    logic                  written;
    logic [PLAY_TAG_W-1:0] tag;
    logic [DATA_W-1:0]     data;
  } entry_t;

  // ==========================================================================
  // Due backlogs and arbiter
  // ==========================================================================

  logic [CHANNELS-1:0][WORD_NUM_W-1:0] played;
  logic [CHANNELS-1:0]                 grant;

  eo_fa_playout_arbiter #(
      .CHANNELS(CHANNELS)
  ) u_arbiter (
      .clk            (clk),
      .rst_n          (rst_n),
      .out_en         (config_regs.out_en),
      .tick           (nco.tick),
      .load           (nco.load),
      .load_channel   (nco.load_channel),
      .load_phase     (nco.load_phase),
      .acquire        (play.acquire),
      .acquire_channel(play.acquire_channel),
      .acquire_count  (play.acquire_count),
      .played         (played),
      .grant          (grant)
  );

  assign play.played = played;

  // ==========================================================================
  // Pick register (y + 1)
  // ==========================================================================

  logic                 pick_valid_q;
  logic [ CHANNELS-1:0] pick_grant_q;
  logic [CHANNEL_W-1:0] pick_channel_q;
  logic                 acquire_q;
  logic [CHANNEL_W-1:0] acquire_channel_q;
  logic [CHANNEL_W-1:0] grant_channel;

  always_comb begin
    grant_channel = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (grant[channel]) grant_channel = grant_channel | CHANNEL_W'(channel);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      acquire_q    <= 1'b0;
    end else begin
      pick_valid_q <= grant != '0;
      acquire_q    <= play.acquire;
    end
  end

  always_ff @(posedge clk) begin
    pick_grant_q      <= grant;
    pick_channel_q    <= grant_channel;
    acquire_channel_q <= play.acquire_channel;
  end

  assign play.picked         = pick_valid_q;
  assign play.picked_channel = pick_channel_q;

  // ==========================================================================
  // Word number and region (y + 1)
  // ==========================================================================
  // The played count already holds the pick, so it is the number after the
  // picked word. An acquisition in the pick cycle replaced it, and such a
  // pick always leaves as fill.

  logic [WORD_NUM_W-1:0] after_word;
  logic [    BASE_W-1:0] pick_base;
  logic [    SIZE_W-1:0] pick_size;

  always_comb begin
    after_word = '0;
    pick_base  = '0;
    pick_size  = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (pick_grant_q[channel]) begin
        after_word = after_word | played[channel];
        pick_base  = pick_base | config_regs.out_base[channel];
        pick_size  = pick_size | config_regs.out_size[channel];
      end
    end
  end

  // Lane and row of the picked word
  logic [WORD_NUM_W-1:0] pick_word;
  logic [    LANE_W-1:0] pick_lane;
  logic [    BASE_W-1:0] pick_row_offset;
  logic [     ROW_W-1:0] pick_row;

  assign pick_word = after_word - 1'b1;
  assign pick_lane = pick_word[LANE_W-1:0];
  assign pick_row_offset = BASE_W'(pick_word[WORD_NUM_W-1:LANE_W]) &
      ((BASE_W'(1) << pick_size) - 1'b1);
  assign pick_row = ROW_W'(pick_base | pick_row_offset);

  logic                             read_valid_q;
  logic [ CHANNEL_W-1:0]            read_channel_q;
  logic [WORD_NUM_W-1:0]            read_word_q;
  logic                             read_acquired_q;
  logic [     LANES-1:0]            read_enable_q;
  logic [     LANES-1:0][ROW_W-1:0] read_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      read_enable_q <= '0;
    end else begin
      read_valid_q <= pick_valid_q;
      for (int lane = 0; lane < LANES; lane++) begin
        read_enable_q[lane] <= pick_valid_q && pick_lane == LANE_W'(lane);
      end
    end
  end

  always_ff @(posedge clk) begin
    read_channel_q  <= pick_channel_q;
    read_word_q     <= pick_word;
    read_acquired_q <= acquire_q && acquire_channel_q == pick_channel_q;
  end

  // Every lane keeps its own copy of the row, loaded only for its own reads,
  // so that each register drives the address pins of one lane's tiles and
  // synthesis cannot merge the copies.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (pick_valid_q && pick_lane == LANE_W'(lane)) read_row_q[lane] <= pick_row;
    end
  end

  // ==========================================================================
  // Lane read (y + 2)
  // ==========================================================================

  logic [  PLAY_TAG_W-1:0] read_tag;
  logic [GENERATION_W-1:0] read_generation;
  logic [  WORD_NUM_W-1:0] read_expected;
  logic                    sweeping_q;

  assign read_tag = {read_generation, read_word_q[WORD_NUM_W-1:LANE_W]};

  always_comb begin
    read_generation = '0;
    read_expected   = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (read_channel_q == CHANNEL_W'(channel)) begin
        read_generation = play.generation[channel];
        read_expected   = play.expected[channel];
      end
    end
  end

  logic                  compare_valid_q;
  logic [ CHANNEL_W-1:0] compare_channel_q;
  logic [    LANE_W-1:0] compare_lane_q;
  logic [PLAY_TAG_W-1:0] compare_tag_q;
  logic [WORD_NUM_W-1:0] compare_word_q;
  logic [WORD_NUM_W-1:0] compare_expected_q;
  logic                  compare_acquired_q;
  logic                  compare_swept_q;

  always_ff @(posedge clk) begin
    if (!rst_n) compare_valid_q <= 1'b0;
    else compare_valid_q <= read_valid_q;
  end

  always_ff @(posedge clk) begin
    compare_channel_q  <= read_channel_q;
    compare_lane_q     <= read_word_q[LANE_W-1:0];
    compare_tag_q      <= read_tag;
    compare_word_q     <= read_word_q;
    compare_expected_q <= read_expected;
    compare_acquired_q <= read_acquired_q;
    compare_swept_q    <= sweeping_q;
  end

  // ==========================================================================
  // Buffer lanes and sweep
  // ==========================================================================
  // After rst_n the sweep clears the written bit of row r of every lane in
  // cycle r. A reassembler write keeps its lane, and the sweep skips it.

  logic   [ROW_W-1:0] sweep_row_q;
  entry_t [LANES-1:0] lane_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping_q  <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweeping_q) begin
      sweeping_q  <= sweep_row_q != ROW_W'(ROWS - 1);
      sweep_row_q <= sweep_row_q + 1'b1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                 write_enable;
    logic   [  ROW_W-1:0] write_address;
    entry_t               write_entry;
    logic   [ENTRY_W-1:0] read_data;

    assign write_enable = play.write[lane] || sweeping_q;
    assign write_address = play.write[lane] ? play.row[lane] : sweep_row_q;
    assign write_entry   = play.write[lane] ? entry_t'({1'b1, play.tag[lane], play.data[lane]}) :
        entry_t'('0);

    eo_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(ENTRY_W)
    ) u_lane (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_entry),
        .read_enable  (read_enable_q[lane]),
        .read_address (read_row_q[lane]),
        .read_data    (read_data)
    );

    assign lane_entry[lane] = entry_t'(read_data);
  end

  // ==========================================================================
  // Tag compare and fill (y + 3)
  // ==========================================================================

  entry_t                  compare_entry;
  logic                    compare_match;
  logic   [WORD_NUM_W-1:0] expected_distance;
  logic                    compare_behind;
  logic                    compare_lost;

  assign compare_entry = lane_entry[compare_lane_q];
  assign compare_match     = compare_entry.written && compare_entry.tag == compare_tag_q &&
      !compare_acquired_q && !compare_swept_q;

  // Word k is behind E when E - k lies from 1 to 2^15
  assign expected_distance = compare_expected_q - compare_word_q;
  assign compare_behind    = expected_distance != '0 &&
      (!expected_distance[WORD_NUM_W-1] || expected_distance[WORD_NUM_W-2:0] == '0);
  assign compare_lost = !compare_match && !compare_acquired_q && compare_behind;

  // ==========================================================================
  // Client egress and events (y + 4)
  // ==========================================================================

  logic [CHANNELS-1:0] compare_hit;
  logic [CHANNELS-1:0] played_word_q;
  logic [CHANNELS-1:0] fill_lost_q;
  logic [CHANNELS-1:0] fill_underrun_q;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      compare_hit[channel] = compare_valid_q && compare_channel_q == CHANNEL_W'(channel);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cl_tx_valid     <= 1'b0;
      cl_tx_channel   <= '0;
      cl_tx_data      <= '0;
      cl_tx_fill      <= 1'b0;
      played_word_q   <= '0;
      fill_lost_q     <= '0;
      fill_underrun_q <= '0;
    end else begin
      cl_tx_valid   <= compare_valid_q;
      cl_tx_channel <= compare_valid_q ? compare_channel_q : '0;
      cl_tx_fill    <= compare_valid_q && !compare_match;
      if (!compare_valid_q) cl_tx_data <= '0;
      else if (compare_match) cl_tx_data <= compare_entry.data;
      else cl_tx_data <= config_regs.fill;
      played_word_q   <= compare_match ? compare_hit : '0;
      fill_lost_q     <= compare_lost ? compare_hit : '0;
      fill_underrun_q <= !compare_match && !compare_lost ? compare_hit : '0;
    end
  end

  assign events.played_word   = played_word_q;
  assign events.fill_lost     = fill_lost_q;
  assign events.fill_underrun = fill_underrun_q;

endmodule
