// ----------------------------------------------------------------------------
// eo_fa_event_if.sv : counted events, alarms and levels to the registers
// ----------------------------------------------------------------------------
// Each event is high in the cycle in which the specification counts it. The
// word events of the reassembler carry the number of words, and cells_sent
// counts both planes' cells of one slot. Levels and counts are registered.

interface eo_fa_event_if #(
    parameter int CHANNELS = eo_fa_pkg::NUM_CHANNELS
);
  import eo_fa_pkg::*;

  // Link receive
  logic [  PLANES-1:0]                    rx_good;
  logic [  PLANES-1:0]                    rx_crc_error;
  logic [  PLANES-1:0]                    rx_drop;
  logic [  PLANES-1:0]                    delineation_loss;
  logic [  PLANES-1:0]                    skew_early;
  logic [  PLANES-1:0]                    skew_late;

  // Segmenter
  logic [  PLANES-1:0]                    tx_tdm;
  logic [  PLANES-1:0]                    tx_be;
  logic [  PLANES-1:0]                    tx_idle;
  logic [CHANNELS-1:0][              1:0] cells_sent;

  // Ingress buffer
  logic [CHANNELS-1:0]                    in_word;
  logic [CHANNELS-1:0]                    in_drop;
  logic [CHANNELS-1:0]                    in_overflow;

  // Reassembler
  logic [  PLANES-1:0]                    unreserved;
  logic [CHANNELS-1:0]                    cells_received;
  logic [CHANNELS-1:0]                    drop_disabled;
  logic [CHANNELS-1:0]                    drop_tag;
  logic [CHANNELS-1:0]                    drop_adapt;
  logic [CHANNELS-1:0][EVENT_COUNT_W-1:0] duplicate;
  logic [CHANNELS-1:0][EVENT_COUNT_W-1:0] out_overflow;
  logic [CHANNELS-1:0][EVENT_COUNT_W-1:0] late;
  logic [CHANNELS-1:0]                    acquisition;
  logic [CHANNELS-1:0]                    acquired;

  // Playout
  logic [CHANNELS-1:0]                    played_word;
  logic [CHANNELS-1:0]                    fill_lost;
  logic [CHANNELS-1:0]                    fill_underrun;

  modport link(
      output rx_good,
      output rx_crc_error,
      output rx_drop,
      output delineation_loss,
      output skew_early,
      output skew_late
  );
  modport segmenter(output tx_tdm, output tx_be, output tx_idle, output cells_sent);
  modport ingress(output in_word, output in_drop, output in_overflow);
  modport reassembler(
      output unreserved,
      output cells_received,
      output drop_disabled,
      output drop_tag,
      output drop_adapt,
      output duplicate,
      output out_overflow,
      output late,
      output acquisition,
      output acquired
  );
  modport playout(output played_word, output fill_lost, output fill_underrun);
  modport csr(
      input rx_good,
      input rx_crc_error,
      input rx_drop,
      input delineation_loss,
      input skew_early,
      input skew_late,
      input tx_tdm,
      input tx_be,
      input tx_idle,
      input cells_sent,
      input in_word,
      input in_drop,
      input in_overflow,
      input unreserved,
      input cells_received,
      input drop_disabled,
      input drop_tag,
      input drop_adapt,
      input duplicate,
      input out_overflow,
      input late,
      input acquisition,
      input acquired,
      input played_word,
      input fill_lost,
      input fill_underrun
  );
endinterface
