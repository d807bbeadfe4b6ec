// ----------------------------------------------------------------------------
// eo_fa_config_if.sv : register settings to the units
// ----------------------------------------------------------------------------
// Every setting is a register of the control unit and holds a write from
// the cycle after the write completes. tx_offset_load is high in that
// cycle for a TX_OFFSET write, when the transmit timer loads.

interface eo_fa_config_if #(
    parameter int CHANNELS = eo_fa_pkg::NUM_CHANNELS
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  // Timer and lock
  logic                               lock_enable;
  logic                               ref_plane;
  logic [    ALIGN_W-1:0]             rx_align;
  logic [TX_OFFSET_W-1:0]             tx_offset;
  logic                               tx_offset_load;

  // Planes
  logic [     PLANES-1:0]             rx_en;
  logic [     PLANES-1:0]             tx_en;

  // Channels
  logic [   CHANNELS-1:0]             in_en;
  logic [   CHANNELS-1:0]             out_en;
  logic [   CHANNELS-1:0][BASE_W-1:0] in_base;
  logic [   CHANNELS-1:0][SIZE_W-1:0] in_size;
  logic [   CHANNELS-1:0][BASE_W-1:0] out_base;
  logic [   CHANNELS-1:0][SIZE_W-1:0] out_size;
  logic [   CHANNELS-1:0][ TAG_W-1:0] conn_tag;
  logic [   CHANNELS-1:0][ TAG_W-1:0] expect_tag;

  // Playout
  logic [     DATA_W-1:0]             fill;

  modport csr(
      output lock_enable,
      output ref_plane,
      output rx_align,
      output tx_offset,
      output tx_offset_load,
      output rx_en,
      output tx_en,
      output in_en,
      output out_en,
      output in_base,
      output in_size,
      output out_base,
      output out_size,
      output conn_tag,
      output expect_tag,
      output fill
  );
  modport unit(
      input lock_enable,
      input ref_plane,
      input rx_align,
      input tx_offset,
      input tx_offset_load,
      input rx_en,
      input tx_en,
      input in_en,
      input out_en,
      input in_base,
      input in_size,
      input out_base,
      input out_size,
      input conn_tag,
      input expect_tag,
      input fill
  );
endinterface
