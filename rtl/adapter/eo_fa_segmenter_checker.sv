// ----------------------------------------------------------------------------
// eo_fa_segmenter_checker.sv : sent counts, cell headers and pin assertions
// ----------------------------------------------------------------------------

module eo_fa_segmenter_checker #(
    parameter int CHANNELS = eo_fa_pkg::NUM_CHANNELS,
    parameter int BEATS    = eo_pkg::BEATS_PER_CELL,
    parameter int SLOTS    = eo_pkg::SLOTS_PER_FRAME,
    parameter int CONTROL  = eo_pkg::CONTROL_PERIOD
) (
    input logic clk,
    input logic rst_n,

    input logic [eo_pkg::CYCLE_W-1:0] tx_cycle,
    input logic                       tx_load,

    input logic [CHANNELS-1:0] in_en,

    input logic [CHANNELS-1:0][   eo_fa_pkg::LEVEL_W-1:0] level,
    input logic [CHANNELS-1:0][eo_fa_pkg::WORD_NUM_W-1:0] received,
    input logic [CHANNELS-1:0][eo_fa_pkg::WORD_NUM_W-1:0] sent,

    input logic [eo_fa_pkg::PLANES-1:0]                           take,
    input logic [eo_fa_pkg::PLANES-1:0][eo_fa_pkg::CHANNEL_W-1:0] take_channel,
    input logic [eo_fa_pkg::PLANES-1:0][  eo_fa_pkg::WORDS_W-1:0] take_count,

    input logic                                          row_valid,
    input eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0] row_entry,
    input logic                                          announce_valid,
    input logic                  [   eo_pkg::SLOT_W-1:0] announce_slot,
    input logic                  [eo_fa_pkg::PLANES-1:0] announce_reserved,

    input logic [eo_fa_pkg::PLANES-1:0]                     fab_tx_valid,
    input logic [eo_fa_pkg::PLANES-1:0][eo_pkg::DATA_W-1:0] fab_tx_data,

    input logic [eo_fa_pkg::PLANES-1:0]      tx_tdm,
    input logic [eo_fa_pkg::PLANES-1:0]      tx_be,
    input logic [eo_fa_pkg::PLANES-1:0]      tx_idle,
    input logic [         CHANNELS-1:0][1:0] cells_sent
);
  import eo_pkg::*;
  import eo_fa_pkg::*;

  localparam int WORDS = BEATS - 1;
  localparam int PAYLOAD_W = DATA_W - HEADER_W;

  // Byte-serial CRC-16-CCITT over bytes 0 to 13 of a 16-byte field
  function automatic logic [CRC_W-1:0] reference_crc(input logic [HEADER_W-1:0] fields);
    logic [CRC_W-1:0] crc;
    crc = 16'hFFFF;
    for (int byte_index = 0; byte_index < HEADER_CRC_BYTES; byte_index++) begin
      crc = crc ^ {fields[HEADER_W-1-8*byte_index-:8], 8'h00};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[15] ? ({crc[14:0], 1'b0} ^ 16'h1021) : {crc[14:0], 1'b0};
      end
    end
    return crc;
  endfunction

`ifndef FORMAL
  // ==========================================================================
  // Sent counts
  // ==========================================================================
  // The take moves W and the level in the same cycle, so R - W is the level.

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    logic [WORD_NUM_W-1:0] backlog;

    assign backlog = received[channel] - sent[channel];

    a_level_backlog :
    assert property (@(posedge clk) disable iff (!rst_n) backlog == WORD_NUM_W'(level[channel]))
    else $error("channel %0d level %0d is not R - W = %0d", channel, level[channel], backlog);

    a_flush_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_en[channel] |=> sent[channel] == received[channel])
    else $error("channel %0d W not set to R by the flush", channel);
  end

  // ==========================================================================
  // Takes, rows and announces
  // ==========================================================================

  localparam int INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  logic [CHANNELS-1:0] in_en_q;

  always_ff @(posedge clk) in_en_q <= in_en;

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_take
    a_take_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        take[plane] |-> tx_cycle == CYCLE_W'(TX_TAKE))
    else $error("plane %0d take outside T - 8", plane);

    a_take_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        take[plane] |-> int'(take_count[plane]) <= WORDS &&
        in_en_q[take_channel[plane][INDEX_W-1:0]])
    else $error("plane %0d take of a disabled channel or too many words", plane);

    a_row_control :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_valid && row_entry[plane].reserved |-> int'(row_entry[plane].channel) < CHANNELS)
    else $error("plane %0d row names a channel out of range", plane);
  end

  a_announce_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      announce_valid |-> tx_cycle == CYCLE_W'(TX_ANNOUNCE))
  else $error("announce outside T - 32");

  a_announce_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      announce_valid |-> int'(announce_slot) < SLOTS)
  else $error("announced slot out of range");

  a_control_free :
  assert property (@(posedge clk) disable iff (!rst_n) announce_valid && is_control_slot(
      announce_slot, CONTROL
  ) |-> announce_reserved == '0)
  else $error("control slot announced as reserved");

  // ==========================================================================
  // Fabric transmit
  // ==========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> fab_tx_valid == '0)
  else $error("fabric transmit active after reset");

  a_planes_together :
  assert property (@(posedge clk) disable iff (!rst_n) fab_tx_valid[0] == fab_tx_valid[1])
  else $error("planes send in different cycles");

  a_beat_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) fab_tx_valid[0] |-> int'(tx_cycle) < BEATS)
  else $error("beat outside cycles 0 to BEATS - 1");

  a_load_ends :
  assert property (@(posedge clk) disable iff (!rst_n) tx_load |=> fab_tx_valid == '0)
  else $error("beats continue after a transmit timer load");

  a_beats_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_tx_valid[0] && int'(tx_cycle) + 1 < BEATS && !tx_load |=> fab_tx_valid[0])
  else $error("cell cut short without a load");

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
    header_t                    header;
    adapt_header_t              adapt;
    logic                       first;
    logic          [PLANES-1:0] kind;

    assign header = fab_tx_data[plane][DATA_W-1-:HEADER_W];
    assign adapt  = fab_tx_data[plane][PAYLOAD_W-1:0];
    assign first  = fab_tx_valid[plane] && tx_cycle == '0;

    a_data_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !fab_tx_valid[plane] |-> fab_tx_data[plane] == '0)
    else $error("plane %0d data not zero with valid low", plane);

    a_header_crc :
    assert property (@(posedge clk) disable iff (!rst_n) first |-> header.crc == reference_crc(
        header
    ))
    else $error("plane %0d header CRC wrong", plane);

    a_header_fixed :
    assert property (@(posedge clk) disable iff (!rst_n)
        first |-> header.flags[FLAG_FS] == 1'b0 && header.flags[FLAG_GR] == 1'b0 &&
        header.lead == '0 && header.slot[15:SLOT_W] == '0 && header.port[7:PORT_W] == '0)
    else $error("plane %0d header carries a field that must be zero", plane);

    a_header_type :
    assert property (@(posedge clk) disable iff (!rst_n)
        first |-> header.cell_type == CELL_TDM && tx_tdm[plane] ||
        header.cell_type == CELL_BE && tx_be[plane] ||
        header.cell_type == CELL_IDLE && tx_idle[plane])
    else $error("plane %0d cell type does not match its event", plane);

    a_adapt_header :
    assert property (@(posedge clk) disable iff (!rst_n)
        first && header.cell_type == CELL_TDM |-> adapt.crc == reference_crc(
        adapt
    ) && adapt.zero_high == '0 && adapt.zero_low == '0 && int'(adapt.words) <= WORDS &&
        (adapt.ts_valid || adapt.words == '0))
    else $error("plane %0d adaptation header malformed", plane);

    a_idle_payload :
    assert property (@(posedge clk) disable iff (!rst_n)
        first && header.cell_type == CELL_IDLE |-> fab_tx_data[plane][PAYLOAD_W-1:0] == '0 &&
        header.tag == '0)
    else $error("plane %0d idle cell with a payload or tag", plane);

    assign kind = {tx_be[plane], tx_idle[plane]};

    a_one_event :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {tx_tdm[plane], kind}
    ) && (first == |{tx_tdm[plane], kind}))
    else $error("plane %0d cell events do not match the beats", plane);
  end

  // ==========================================================================
  // Channel events
  // ==========================================================================

  logic [$clog2(2*CHANNELS+1)-1:0] sent_total;

  always_comb begin
    sent_total = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      sent_total = sent_total + $bits(sent_total)'(cells_sent[channel]);
    end
  end

  a_cells_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(sent_total) == int'(tx_tdm[0]) + int'(tx_tdm[1]))
  else $error("CELLS_SENT does not match the TDM cells");

`else
  // ==========================================================================
  // Proof forms
  // ==========================================================================

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_formal
    f_level_backlog :
    assert property (@(posedge clk)
        !rst_n || received[channel] - sent[channel] == WORD_NUM_W'(level[channel]));
  end

  f_planes_together :
  assert property (@(posedge clk) !rst_n || fab_tx_valid[0] == fab_tx_valid[1]);

  f_beat_cycles :
  assert property (@(posedge clk) !rst_n || !fab_tx_valid[0] || int'(tx_cycle) < BEATS);

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_formal_plane
    f_data_zero :
    assert property (@(posedge clk) !rst_n || fab_tx_valid[plane] || fab_tx_data[plane] == '0);

    f_take_cycle :
    assert property (@(posedge clk) !rst_n || !take[plane] || tx_cycle == CYCLE_W'(TX_TAKE));
  end
`endif

endmodule

`ifndef SYNTHESIS
bind eo_fa_segmenter eo_fa_segmenter_checker #(
    .CHANNELS(CHANNELS),
    .BEATS   (BEATS),
    .SLOTS   (SLOTS),
    .CONTROL (CONTROL)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .tx_cycle         (timer.tx_cycle),
    .tx_load          (timer.tx_load),
    .in_en            (config_regs.in_en),
    .level            (takes.level),
    .received         (takes.received),
    .sent             (sent_q),
    .take             (takes.take),
    .take_channel     (takes.channel),
    .take_count       (takes.count),
    .row_valid        (row.valid),
    .row_entry        (row.entry),
    .announce_valid   (be_announce_valid),
    .announce_slot    (be_announce_slot),
    .announce_reserved(be_announce_reserved),
    .fab_tx_valid     (fab_tx_valid),
    .fab_tx_data      (fab_tx_data),
    .tx_tdm           (events.tx_tdm),
    .tx_be            (events.tx_be),
    .tx_idle          (events.tx_idle),
    .cells_sent       (events.cells_sent)
);
`endif
