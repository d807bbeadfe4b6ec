// ----------------------------------------------------------------------------
// eo_fa_play_write_if.sv : reassembler writes and counts to the playout
// ----------------------------------------------------------------------------
// A check in cycle x presents an acquisition in x, which sets the played
// count to acquire_count and the due backlog to 0 from x + 1, and writes the
// words that pass in x + 1, one lane each. expected and generation hold the
// check's changes from x + 1. played is the playout's count of the next word
// to play, read by every check. picked and picked_channel report a pick of
// cycle y in y + 1.

interface eo_fa_play_write_if #(
    parameter int CHANNELS = eo_fa_pkg::NUM_CHANNELS,
    parameter int ROW_W    = 8
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  // Lane writes
  logic [     LANES-1:0]                   write;
  logic [     LANES-1:0][       ROW_W-1:0] row;
  logic [     LANES-1:0][  PLAY_TAG_W-1:0] tag;
  logic [     LANES-1:0][      DATA_W-1:0] data;

  // Acquisition
  logic                                    acquire;
  logic [ CHANNEL_W-1:0]                   acquire_channel;
  logic [WORD_NUM_W-1:0]                   acquire_count;

  // Channel state
  logic [  CHANNELS-1:0][  WORD_NUM_W-1:0] expected;
  logic [  CHANNELS-1:0][GENERATION_W-1:0] generation;
  logic [  CHANNELS-1:0][  WORD_NUM_W-1:0] played;

  // Picks
  logic                                    picked;
  logic [ CHANNEL_W-1:0]                   picked_channel;

  modport reassembler(
      output write,
      output row,
      output tag,
      output data,
      output acquire,
      output acquire_channel,
      output acquire_count,
      output expected,
      output generation,
      input played,
      input picked,
      input picked_channel
  );
  modport playout(
      input write,
      input row,
      input tag,
      input data,
      input acquire,
      input acquire_channel,
      input acquire_count,
      input expected,
      input generation,
      output played,
      output picked,
      output picked_channel
  );
  modport monitor(input expected, input played);
endinterface
