// ----------------------------------------------------------------------------
// eo_fa_ingress_checker.sv : ingress buffer level, take and lane assertions
// ----------------------------------------------------------------------------

module eo_fa_ingress_checker #(
    parameter int CHANNELS     = eo_fa_pkg::NUM_CHANNELS,
    parameter int BEATS        = eo_pkg::BEATS_PER_CELL,
    parameter int BUFFER_WORDS = eo_fa_pkg::BUFFER_WORDS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic [CHANNELS-1:0]                        in_en,
    input logic [CHANNELS-1:0][eo_fa_pkg::SIZE_W-1:0] in_size,

    input logic [CHANNELS-1:0][   eo_fa_pkg::LEVEL_W-1:0] level,
    input logic [CHANNELS-1:0][eo_fa_pkg::WORD_NUM_W-1:0] received,
    input logic [CHANNELS-1:0]                            ts_valid,

    input logic [CHANNELS-1:0] in_word,
    input logic [CHANNELS-1:0] in_drop,
    input logic [CHANNELS-1:0] in_overflow,

    input logic [eo_fa_pkg::PLANES-1:0]                           take,
    input logic [eo_fa_pkg::PLANES-1:0][eo_fa_pkg::CHANNEL_W-1:0] take_channel,
    input logic [eo_fa_pkg::PLANES-1:0][  eo_fa_pkg::WORDS_W-1:0] take_count,

    input logic [eo_fa_pkg::PLANES-1:0][BEATS-2:0][eo_pkg::DATA_W-1:0] words,

    input logic [eo_fa_pkg::LANES-1:0] write_lane,
    input logic [$clog2(BUFFER_WORDS / eo_fa_pkg::LANES)-1:0] write_row,
    input logic [eo_fa_pkg::LANES-1:0] read_lane,
    input logic [eo_fa_pkg::LANES-1:0][$clog2(BUFFER_WORDS/eo_fa_pkg::LANES)-1:0] read_row
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int WORDS = BEATS - 1;

  // Both planes taking from one channel
  logic               shared_take;
  logic [  WORDS_W:0] shared_count;
  logic [LEVEL_W-1:0] level0;
  logic [LEVEL_W-1:0] level1;

  assign shared_take  = &take && take_channel[0] == take_channel[1];
  assign shared_count = take_count[0] + take_count[1];
  assign level0       = level[take_channel[0]];
  assign level1       = level[take_channel[1]];

`ifndef FORMAL
  // ==========================================================================
  // Word events
  // ==========================================================================

  a_one_word :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_word | in_drop))
  else $error("more than one client word decided in a cycle");

  a_word_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) (in_word & in_drop) == '0)
  else $error("client word both accepted and dropped");

  a_overflow_drop :
  assert property (@(posedge clk) disable iff (!rst_n) (in_overflow & ~in_drop) == '0)
  else $error("overflow without a drop");

  a_accept_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (in_word & ~in_en) == '0)
  else $error("client word accepted with IN_EN clear");

  // ==========================================================================
  // Levels and counts
  // ==========================================================================

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    logic [LEVEL_W-1:0] region;

    assign region = LEVEL_W'(LANES) << in_size[channel];

    a_level_region :
    assert property (@(posedge clk) disable iff (!rst_n) level[channel] <= region)
    else $error("channel %0d level %0d above its region", channel, level[channel]);

    a_level_flushed :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ts_valid[channel] |-> level[channel] == '0)
    else $error("channel %0d holds words with TS_VALID clear", channel);

    a_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_en[channel] |=> level[channel] == '0 && !ts_valid[channel])
    else $error("channel %0d not flushed", channel);

    a_received_step :
    assert property (@(posedge clk) disable iff (!rst_n) received[channel] != $past(
        received[channel]
    ) |-> received[channel] == $past(
        received[channel]
    ) + 1'b1 && $past(
        in_word[channel]
    ))
    else $error("channel %0d received count moved without a word", channel);
  end

  // ==========================================================================
  // Takes
  // ==========================================================================
  // A take never asks for more words than the level holds, both planes
  // together when they share a channel.

  a_take_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      take[0] |-> int'(take_count[0]) <= WORDS && int'(take_channel[0]) < CHANNELS)
  else $error("plane 0 take out of range");

  a_take_count1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      take[1] |-> int'(take_count[1]) <= WORDS && int'(take_channel[1]) < CHANNELS)
  else $error("plane 1 take out of range");

  a_take_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      take[0] && !shared_take |-> LEVEL_W'(take_count[0]) <= level0)
  else $error("plane 0 takes more words than the level");

  a_take_level1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      take[1] && !shared_take |-> LEVEL_W'(take_count[1]) <= level1)
  else $error("plane 1 takes more words than the level");

  a_take_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      shared_take |-> LEVEL_W'(shared_count) <= level0)
  else $error("both planes take more words than the level");

  // Words come back three cycles after the take, plane 1 a cycle later
  logic [2:0]              take0_q;
  logic [3:0]              take1_q;
  logic [2:0][WORDS_W-1:0] count0_q;
  logic [3:0][WORDS_W-1:0] count1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take0_q <= '0;
      take1_q <= '0;
    end else begin
      take0_q <= {take0_q[1:0], take[0]};
      take1_q <= {take1_q[2:0], take[1]};
    end
    count0_q <= {count0_q[1:0], take_count[0]};
    count1_q <= {count1_q[2:0], take_count[1]};
  end

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    a_zero_beyond0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        take0_q[2] && word >= int'(count0_q[2]) |-> words[0][word] == '0)
    else $error("plane 0 word %0d beyond the count is not zero", word);

    a_zero_beyond1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        take1_q[3] && word >= int'(count1_q[3]) |-> words[1][word] == '0)
    else $error("plane 1 word %0d beyond the count is not zero", word);
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  // A word that lands on an entry being taken is written after the read.

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_write_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(write_lane[lane] && read_lane[lane] && write_row == read_row[lane]))
    else $error("lane %0d written and read at one row in one cycle", lane);
  end

`else
  // ==========================================================================
  // Proof forms
  // ==========================================================================

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_formal
    f_level_region :
    assert property (@(posedge clk)
        !rst_n || level[channel] <= (LEVEL_W'(LANES) << in_size[channel]));

    f_level_flushed :
    assert property (@(posedge clk) !rst_n || ts_valid[channel] || level[channel] == '0);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_formal_lane
    f_write_after_read :
    assert property (@(posedge clk)
        !rst_n || !(write_lane[lane] && read_lane[lane] && write_row == read_row[lane]));
  end

  f_take_shared :
  assert property (@(posedge clk) !rst_n || !shared_take || LEVEL_W'(shared_count) <= level0);

  f_take_level :
  assert property (@(posedge clk) !rst_n || !take[0] || LEVEL_W'(take_count[0]) <= level0);

  f_take_level1 :
  assert property (@(posedge clk) !rst_n || !take[1] || LEVEL_W'(take_count[1]) <= level1);
`endif

endmodule

`ifndef SYNTHESIS
bind eo_fa_ingress eo_fa_ingress_checker #(
    .CHANNELS    (CHANNELS),
    .BEATS       (BEATS),
    .BUFFER_WORDS(BUFFER_WORDS)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_en       (config_regs.in_en),
    .in_size     (config_regs.in_size),
    .level       (takes.level),
    .received    (takes.received),
    .ts_valid    (takes.ts_valid),
    .in_word     (events.in_word),
    .in_drop     (events.in_drop),
    .in_overflow (events.in_overflow),
    .take        (takes.take),
    .take_channel(takes.channel),
    .take_count  (takes.count),
    .words       (takes.words),
    .write_lane  (write_q),
    .write_row   (write_row_q),
    .read_lane   (read_q),
    .read_row    (read_row_q)
);
`endif
