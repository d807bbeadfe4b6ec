// ----------------------------------------------------------------------------
// eo_fa_ingress.sv : client word buffer, counts and take reads
// ----------------------------------------------------------------------------

module eo_fa_ingress #(
    parameter int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter int BEATS        = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS        = eo_pkg::SLOTS_PER_FRAME,
    parameter int BUFFER_WORDS = eo_fa_pkg::BUFFER_WORDS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    eo_fa_timer_if.sink  timer,
    eo_fa_config_if.unit config_regs,

    // Client ingress pins
    input logic                            cl_rx_valid,
    input logic [eo_fa_pkg::CHANNEL_W-1:0] cl_rx_channel,
    input logic [      eo_pkg::DATA_W-1:0] cl_rx_data,

    eo_fa_take_if.ingress  takes,
    eo_fa_event_if.ingress events
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int ROWS = BUFFER_WORDS / LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int LANE_W = $clog2(LANES);
  localparam int WORDS = BEATS - 1;
  localparam int STAMP_W = time_width(SLOTS);

  if (BEATS < 2 || BEATS > LANES || CHANNELS > NUM_CHANNELS || ROWS != 2 ** ROW_W ||
      ROW_W > BASE_W) begin : g_bad_size
    $error("eo_fa_ingress: BEATS, CHANNELS or BUFFER_WORDS out of range");
  end

  // Row of a word number in a region: base plus the word's row modulo the size
  function automatic logic [ROW_W-1:0] region_row(input logic [BASE_W-1:0] base,
                                                  input logic [SIZE_W-1:0] size,
                                                  input logic [BASE_W-1:0] word_row);
    logic [BASE_W-1:0] row_mask;
    row_mask = BASE_W'((1 << size) - 1);
    return ROW_W'(base + (word_row & row_mask));
  endfunction

  // ==========================================================================
  // Pin register
  // ==========================================================================
  // Channels at or above CHANNELS are dropped here and counted nowhere.

  logic               pin_valid_q;
  logic [INDEX_W-1:0] pin_channel_q;
  logic [ DATA_W-1:0] pin_data_q;
  logic [ TIME_W-1:0] pin_time_q;

  always_ff @(posedge clk) begin
    if (!rst_n) pin_valid_q <= 1'b0;
    else pin_valid_q <= cl_rx_valid && int'(cl_rx_channel) < CHANNELS;
  end

  always_ff @(posedge clk) begin
    if (cl_rx_valid) begin
      pin_channel_q <= INDEX_W'(cl_rx_channel);
      pin_data_q    <= cl_rx_data;
      pin_time_q    <= TIME_W'(timer.local_time[STAMP_W-1:0]);
    end
  end

  // ==========================================================================
  // Accept decision
  // ==========================================================================

  logic [   LEVEL_W-1:0] level_q        [CHANNELS];
  logic [WORD_NUM_W-1:0] received_q     [CHANNELS];
  logic [    TIME_W-1:0] arrival_q      [CHANNELS];
  logic [  CHANNELS-1:0] ts_valid_q;

  logic [   LEVEL_W-1:0] decide_level;
  logic [   LEVEL_W-1:0] decide_region;
  logic                  decide_enabled;
  logic                  decide_room;
  logic                  accept;
  logic                  reject;
  logic                  overflow;

  assign decide_level   = level_q[pin_channel_q];
  assign decide_region  = LEVEL_W'(LANES) << config_regs.in_size[pin_channel_q];
  assign decide_enabled = config_regs.in_en[pin_channel_q];
  assign decide_room    = decide_level < decide_region;
  assign accept         = pin_valid_q && decide_enabled && decide_room;
  assign reject         = pin_valid_q && !accept;
  assign overflow       = pin_valid_q && decide_enabled && !decide_room;

  // The word events leave from the decision itself, because IN_EN and the
  // level of the decision cycle settle them and they count in that cycle.
  always_comb begin
    events.in_word                    = '0;
    events.in_drop                    = '0;
    events.in_overflow                = '0;
    events.in_word[pin_channel_q]     = accept;
    events.in_drop[pin_channel_q]     = reject;
    events.in_overflow[pin_channel_q] = overflow;
  end

  // ==========================================================================
  // Channel state
  // ==========================================================================

  // Words removed by the takes of the current cycle, per channel
  logic [CHANNELS-1:0][WORDS_W:0] taken;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      taken[channel] = '0;
      for (int plane = 0; plane < PLANES; plane++) begin
        if (takes.take[plane] && int'(takes.channel[plane]) == channel) begin
          taken[channel] = taken[channel] + (WORDS_W + 1)'(takes.count[plane]);
        end
      end
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    logic arrives;

    assign arrives = accept && int'(pin_channel_q) == channel;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        level_q[channel]    <= '0;
        received_q[channel] <= '0;
        arrival_q[channel]  <= '0;
        ts_valid_q[channel] <= 1'b0;
      end else begin
        if (!config_regs.in_en[channel]) begin
          level_q[channel]    <= '0;
          ts_valid_q[channel] <= 1'b0;
        end else begin
          level_q[channel] <= level_q[channel] + LEVEL_W'(arrives) - LEVEL_W'(taken[channel]);
          if (arrives) ts_valid_q[channel] <= 1'b1;
        end
        if (arrives) begin
          received_q[channel] <= received_q[channel] + 1'b1;
          arrival_q[channel]  <= pin_time_q;
        end
      end
    end

    assign takes.level[channel]    = level_q[channel];
    assign takes.received[channel] = received_q[channel];
    assign takes.arrival[channel]  = arrival_q[channel];
    assign takes.ts_valid[channel] = ts_valid_q[channel];
  end

  // ==========================================================================
  // Lane write
  // ==========================================================================
  // An accepted word is written two cycles after its decision, so a word
  // decided from T - 7 can only land on an entry that both planes have
  // already read.

  logic                     store_valid_q;
  logic [LANE_W+BASE_W-1:0] store_number_q;
  logic [       BASE_W-1:0] store_base_q;
  logic [       SIZE_W-1:0] store_size_q;
  logic [       DATA_W-1:0] store_data_q;

  logic [        LANES-1:0] write_q;
  logic [        ROW_W-1:0] write_row_q;
  logic [       DATA_W-1:0] write_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_valid_q <= 1'b0;
      write_q       <= '0;
    end else begin
      store_valid_q                       <= accept;
      write_q                             <= '0;
      write_q[store_number_q[LANE_W-1:0]] <= store_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      store_number_q <= received_q[pin_channel_q][LANE_W+BASE_W-1:0];
      store_base_q   <= config_regs.in_base[pin_channel_q];
      store_size_q   <= config_regs.in_size[pin_channel_q];
      store_data_q   <= pin_data_q;
    end
    if (store_valid_q) begin
      write_row_q  <= region_row(store_base_q, store_size_q, store_number_q[LANE_W+:BASE_W]);
      write_data_q <= store_data_q;
    end
  end

  // ==========================================================================
  // Take reads
  // ==========================================================================
  // Plane 0 reads in the cycle after its take and plane 1 in the cycle after
  // that. Lane l holds word (first + i) of the take for the one i below 8
  // with (first + i) mod 8 = l, and the lane is read only when i < count.

  logic                     hold_take_q;
  logic [      INDEX_W-1:0] hold_channel_q;
  logic [      WORDS_W-1:0] hold_count_q;
  logic [LANE_W+BASE_W-1:0] hold_first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) hold_take_q <= 1'b0;
    else hold_take_q <= takes.take[1];
  end

  always_ff @(posedge clk) begin
    if (takes.take[1]) begin
      hold_channel_q <= takes.channel[1][INDEX_W-1:0];
      hold_count_q   <= takes.count[1];
      hold_first_q   <= takes.first_word[1][LANE_W+BASE_W-1:0];
    end
  end

  // Take whose lanes are addressed this cycle
  logic                     address_take;
  logic [      INDEX_W-1:0] address_channel;
  logic [      WORDS_W-1:0] address_count;
  logic [LANE_W+BASE_W-1:0] address_first;

  assign address_take    = takes.take[0] || hold_take_q;
  assign address_channel = takes.take[0] ? takes.channel[0][INDEX_W-1:0] : hold_channel_q;
  assign address_count   = takes.take[0] ? takes.count[0] : hold_count_q;
  assign address_first   = takes.take[0] ? takes.first_word[0][LANE_W+BASE_W-1:0] : hold_first_q;

  logic [LANES-1:0]            read_q;
  logic [LANES-1:0][ROW_W-1:0] read_row_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_address
    logic [LANE_W-1:0] position;
    logic [BASE_W-1:0] word_row;

    // Lanes below the first word's lane hold words of the next row
    assign position = LANE_W'(lane) - address_first[LANE_W-1:0];
    assign word_row = address_first[LANE_W+:BASE_W] +
        BASE_W'(lane < int'(address_first[LANE_W-1:0]));

    always_ff @(posedge clk) begin
      if (!rst_n) read_q[lane] <= 1'b0;
      else read_q[lane] <= address_take && WORDS_W'(position) < address_count;
    end

    always_ff @(posedge clk) begin
      if (address_take) begin
        read_row_q[lane] <= region_row(config_regs.in_base[address_channel],
                                       config_regs.in_size[address_channel], word_row);
      end
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic [LANES-1:0][DATA_W-1:0] lane_data;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    eo_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(DATA_W)
    ) u_lane (
        .clk          (clk),
        .write_enable (write_q[lane]),
        .write_address(write_row_q),
        .write_data   (write_data_q),
        .read_enable  (read_q[lane]),
        .read_address (read_row_q[lane]),
        .read_data    (lane_data[lane])
    );
  end

  // ==========================================================================
  // Words to the segmenter
  // ==========================================================================
  // Lane data arrives two cycles after each take's address cycle, plane 0
  // first. Lanes not read give zero, so the words beyond the count are zero.

  // Address cycle to read cycle, then read cycle to data cycle
  logic              address_plane0_q;
  logic              address_plane1_q;
  logic              data_plane0_q;
  logic              data_plane1_q;
  logic [LANE_W-1:0] address_first_q;
  logic [LANE_W-1:0] data_first_q;
  logic [ LANES-1:0] data_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_plane0_q <= 1'b0;
      address_plane1_q <= 1'b0;
      data_plane0_q    <= 1'b0;
      data_plane1_q    <= 1'b0;
    end else begin
      address_plane0_q <= takes.take[0];
      address_plane1_q <= hold_take_q && !takes.take[0];
      data_plane0_q    <= address_plane0_q;
      data_plane1_q    <= address_plane1_q;
    end
  end

  always_ff @(posedge clk) begin
    address_first_q <= address_first[LANE_W-1:0];
    data_first_q    <= address_first_q;
    data_read_q     <= read_q;
  end

  logic [WORDS-1:0][DATA_W-1:0] rotated;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      logic [LANE_W-1:0] lane;
      lane          = data_first_q + LANE_W'(word);
      rotated[word] = data_read_q[lane] ? lane_data[lane] : '0;
    end
  end

  logic [PLANES-1:0][WORDS-1:0][DATA_W-1:0] words_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_q <= '0;
    end else begin
      if (data_plane0_q) words_q[0] <= rotated;
      if (data_plane1_q) words_q[1] <= rotated;
    end
  end

  assign takes.words = words_q;

endmodule
