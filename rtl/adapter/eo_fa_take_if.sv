// ----------------------------------------------------------------------------
// eo_fa_take_if.sv : ingress buffer state, takes and words of the segmenter
// ----------------------------------------------------------------------------
// The buffer state is registered and read by the segmenter in T - 9. A take
// is presented in T - 8 of the transmit slot, with the number of its first
// word (the channel's W before the take) and its count n, zero included.
// The words come back with zero beyond the count: plane 0 in T - 2 and
// plane 1 in T - 1, word i of the take in words[p][i].

interface eo_fa_take_if #(
    parameter int CHANNELS = eo_fa_pkg::NUM_CHANNELS,
    parameter int BEATS    = eo_pkg::BEATS_PER_CELL
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  // Buffer state
  logic [CHANNELS-1:0][   LEVEL_W-1:0]             level;
  logic [CHANNELS-1:0][WORD_NUM_W-1:0]             received;
  logic [CHANNELS-1:0][    TIME_W-1:0]             arrival;
  logic [CHANNELS-1:0]                             ts_valid;

  // Takes
  logic [  PLANES-1:0]                             take;
  logic [  PLANES-1:0][ CHANNEL_W-1:0]             channel;
  logic [  PLANES-1:0][   WORDS_W-1:0]             count;
  logic [  PLANES-1:0][WORD_NUM_W-1:0]             first_word;

  // Words
  logic [  PLANES-1:0][     BEATS-2:0][DATA_W-1:0] words;

  modport ingress(
      output level,
      output received,
      output arrival,
      output ts_valid,
      input take,
      input channel,
      input count,
      input first_word,
      output words
  );
  modport segmenter(
      input level,
      input received,
      input arrival,
      input ts_valid,
      output take,
      output channel,
      output count,
      output first_word,
      input words
  );
  modport monitor(input level);
endinterface
