// ----------------------------------------------------------------------------
// eo_fa_csr_decode.sv : adapter APB address decode and access decision
// ----------------------------------------------------------------------------

module eo_fa_csr_decode #(
    parameter  int CHANNELS         = eo_fa_pkg::NUM_CHANNELS,
    parameter  int SLOTS            = eo_pkg::SLOTS_PER_FRAME,
    parameter  int CONTROL          = eo_pkg::CONTROL_PERIOD,
    parameter  int BUFFER_WORDS     = eo_fa_pkg::BUFFER_WORDS_DEFAULT,
    localparam int CHANNEL_SELECT_W = $clog2(CHANNELS)
) (
    input logic clk,

    // APB
    input logic [15:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,

    // State behind the refusal rules
    input logic                                          lock_enable,
    input logic                                          tx_enabled,
    input logic                                          armed,
    input logic                                          draining,
    input logic                                          shadow_valid,
    input logic                                          active_valid,
    input eo_fa_pkg::map_entry_t [eo_fa_pkg::PLANES-1:0] map_data,
    input logic                                          channel_in_en,
    input logic                                          channel_out_en,

    // Decoded address
    output eo_fa_csr_pkg::address_hit_t                                       hit_q,
    output logic                                                              plane_select,
    output logic                        [               CHANNEL_SELECT_W-1:0] channel_select,
    output logic                        [eo_fa_csr_pkg::REGISTER_INDEX_W-1:0] register_index,
    output logic                        [ eo_fa_csr_pkg::COUNTER_INDEX_W-1:0] counter_index,
    output logic                        [    eo_fa_csr_pkg::FILL_INDEX_W-1:0] fill_index,

    // Decision for the first access cycle
    output logic                   access_error,
    output logic                   switch_accept,
    output eo_fa_csr_pkg::access_e access_kind,
    output eo_pkg::ctrl_op_e       switch_op
);
  import eo_pkg::*;
  import eo_fa_pkg::*;
  import eo_fa_csr_pkg::*;

  localparam int ROWS = BUFFER_WORDS / LANES;
  localparam int SIZE_CODE_LIMIT = size_code_max(BUFFER_WORDS);
  localparam int CHANNEL_REGISTERS = 12;
  localparam logic signed [TX_OFFSET_W-1:0] TX_OFFSET_LOW = TX_OFFSET_W'(-TX_OFFSET_LIMIT);
  localparam logic signed [TX_OFFSET_W-1:0] TX_OFFSET_HIGH = TX_OFFSET_W'(TX_OFFSET_LIMIT);

  // ==========================================================================
  // Address decode
  // ==========================================================================

  logic                         aligned;
  logic                         full_strobe;
  logic         [CHANNEL_W-1:0] channel_index;
  logic                         channel_mapped;
  logic                         channel_page;
  address_hit_t                 hit;

  assign aligned = paddr[1:0] == 2'b00;
  assign full_strobe = pstrb == 4'hF;
  assign plane_select = paddr[2];
  assign channel_index = paddr[11:6];
  assign channel_select = CHANNEL_SELECT_W'(channel_index);
  assign channel_mapped = (CHANNEL_W + 1)'(channel_index) < (CHANNEL_W + 1)'(CHANNELS);
  assign register_index = paddr[5:2];
  assign counter_index = paddr[5:2];
  assign fill_index = paddr[4:2];

  assign hit.id = paddr == ADDR_ID;
  assign hit.configuration = paddr == ADDR_CONFIG;
  assign hit.ctrl = paddr == ADDR_CTRL;
  assign hit.align = paddr == ADDR_ALIGN;
  assign hit.tx_offset = paddr == ADDR_TX_OFFSET;
  assign hit.lock_status = paddr == ADDR_LOCK_STATUS;
  assign hit.timer = paddr == ADDR_TIMER;
  assign hit.tx_timer = paddr == ADDR_TX_TIMER;
  assign hit.switch_frame = paddr == ADDR_SWITCH_FRAME;
  assign hit.switch_ctrl = paddr == ADDR_SWITCH_CTRL;
  assign hit.map_status = paddr == ADDR_MAP_STATUS;
  assign hit.map_access = paddr == ADDR_MAP_ACCESS;
  assign hit.map_data = paddr == ADDR_MAP_DATA;
  assign hit.lock_threshold = paddr == ADDR_LOCK_THRESHOLD;
  assign hit.unlock_threshold = paddr == ADDR_UNLOCK_THRESHOLD;
  assign hit.reacquire_threshold = paddr == ADDR_REACQUIRE_THRESHOLD;
  assign hit.lock_cells = paddr == ADDR_LOCK_CELLS;
  assign hit.holdover_slots = paddr == ADDR_HOLDOVER_SLOTS;
  assign hit.int_status = paddr == ADDR_INT_STATUS;
  assign hit.int_enable = paddr == ADDR_INT_ENABLE;

  assign hit.fill = aligned && paddr[15:5] == PAGE_FILL;
  assign hit.plane_ctrl = aligned && paddr[15:3] == PAGE_PLANE_CTRL;
  assign hit.plane_status = aligned && paddr[15:3] == PAGE_PLANE_STATUS;
  assign hit.plane_offset = aligned && paddr[15:3] == PAGE_PLANE_OFFSET;
  assign hit.plane_counter = aligned && paddr[15:7] == PAGE_PLANE_COUNTER &&
      counter_index < COUNTER_INDEX_W'(PLANE_COUNTERS);

  assign channel_page = aligned && channel_mapped && paddr[15:12] == PAGE_CHANNEL &&
      register_index < REGISTER_INDEX_W'(CHANNEL_REGISTERS);
  assign hit.ch_ctrl = channel_page && register_index == REG_CH_CTRL;
  assign hit.ch_status = channel_page && register_index == REG_CH_STATUS;
  assign hit.ch_in_buffer = channel_page && register_index == REG_CH_IN_BUFFER;
  assign hit.ch_out_buffer = channel_page && register_index == REG_CH_OUT_BUFFER;
  assign hit.ch_conn_tag = channel_page && register_index == REG_CH_CONN_TAG;
  assign hit.ch_expect_tag = channel_page && register_index == REG_CH_EXPECT_TAG;
  assign hit.ch_delay = channel_page && register_index == REG_CH_DELAY;
  assign hit.ch_nominal = channel_page && register_index == REG_CH_NOMINAL;
  assign hit.ch_range = channel_page && register_index == REG_CH_RANGE;
  assign hit.ch_loop = channel_page && register_index == REG_CH_LOOP;
  assign hit.ch_freq = channel_page && register_index == REG_CH_FREQ;
  assign hit.ch_level = channel_page && register_index == REG_CH_LEVEL;
  assign hit.channel_counter = aligned && channel_mapped &&
      paddr[15:12] == PAGE_CHANNEL_COUNTER &&
      counter_index < COUNTER_INDEX_W'(CHANNEL_COUNTERS);

  // ==========================================================================
  // Write data checks
  // ==========================================================================

  logic                          full_strobe_q;
  logic                          switch_ctrl_one_hot;
  logic                          align_in_range;
  logic                          tx_offset_in_range;
  logic                          row_in_range;
  logic                          row_control;
  logic                          buffer_legal;
  logic signed [TX_OFFSET_W-1:0] tx_offset_value;
  logic        [     SLOT_W-1:0] map_row;
  logic        [     BASE_W-1:0] buffer_base;
  logic        [     SIZE_W-1:0] buffer_size;
  logic        [     BASE_W-1:0] size_mask;
  logic        [       BASE_W:0] buffer_end;

  assign tx_offset_value = signed'(pwdata[TX_OFFSET_W-1:0]);
  assign map_row         = pwdata[SLOT_W-1:0];
  assign buffer_base     = pwdata[BASE_W-1:0];
  assign buffer_size     = pwdata[BUFFER_SIZE_LSB+:SIZE_W];
  assign size_mask       = ~({BASE_W{1'b1}} << buffer_size);
  assign buffer_end      = {1'b0, buffer_base} + ((BASE_W + 1)'(1) << buffer_size);

  // Address and write data are valid from the setup cycle, so their decode is
  // registered there. It is taken in every setup cycle, also while rst_n is
  // low, so an access whose setup falls in the last reset cycle is decoded.
  always_ff @(posedge clk) begin
    if (psel && !penable) begin
      hit_q <= hit;
      full_strobe_q <= full_strobe;
      switch_ctrl_one_hot <= pwdata[2:0] == 3'b001 || pwdata[2:0] == 3'b010 ||
          pwdata[2:0] == 3'b100;
      align_in_range <= pwdata[RX_ALIGN_LSB+:ALIGN_W] >= ALIGN_W'(RX_ALIGN_MIN);
      tx_offset_in_range <= tx_offset_value >= TX_OFFSET_LOW && tx_offset_value <= TX_OFFSET_HIGH;
      row_in_range <= 32'(map_row) < 32'(SLOTS);
      row_control <= is_control_slot(map_row, CONTROL);
      buffer_legal <= 32'(buffer_size) <= 32'(SIZE_CODE_LIMIT) &&
          (buffer_base & size_mask) == '0 && 32'(buffer_end) <= 32'(ROWS);
    end
  end

  // ==========================================================================
  // Access decision
  // ==========================================================================
  // Refusals of the register block are decided in the first cycle of the
  // access phase. The slot maps refuse an arm for a passed boundary and a
  // disarm in a swap cycle through the error returned with the acknowledge.

  logic mapped;
  logic read_only;
  logic rule_refused;
  logic switch_busy;
  logic map_data_illegal;

  assign switch_busy = armed || draining;

  always_comb begin
    map_data_illegal = 1'b0;
    for (int plane = 0; plane < PLANES; plane++) begin
      if (map_data[plane].reserved &&
          (CHANNEL_W + 1)'(map_data[plane].channel) >= (CHANNEL_W + 1)'(CHANNELS)) begin
        map_data_illegal = 1'b1;
      end
    end
  end

  always_comb begin
    mapped       = 1'b1;
    read_only    = 1'b0;
    rule_refused = 1'b0;
    access_kind  = ACCESS_LOCAL;
    switch_op    = CTRL_SWITCH_FRAME;

    if (hit_q.id || hit_q.configuration || hit_q.lock_status || hit_q.timer || hit_q.tx_timer ||
        hit_q.map_status || hit_q.plane_offset || hit_q.ch_freq || hit_q.ch_level) begin
      read_only = 1'b1;
    end else if (hit_q.align) begin
      rule_refused = lock_enable || !align_in_range;
    end else if (hit_q.tx_offset) begin
      rule_refused = tx_enabled || !tx_offset_in_range;
    end else if (hit_q.switch_frame) begin
      rule_refused = switch_busy;
      if (pwrite) access_kind = ACCESS_CTRL;
    end else if (hit_q.switch_ctrl) begin
      if (pwdata[BIT_ARM]) begin
        switch_op    = CTRL_ARM;
        rule_refused = !shadow_valid || switch_busy;
      end else if (pwdata[BIT_DISARM]) begin
        switch_op    = CTRL_DISARM;
        rule_refused = !armed;
      end else begin
        switch_op    = CTRL_COMMIT_VALID;
        rule_refused = switch_busy;
      end
      if (!switch_ctrl_one_hot) rule_refused = 1'b1;
      if (pwrite) access_kind = ACCESS_CTRL;
    end else if (hit_q.map_access) begin
      if (pwdata[BIT_MAP_WRITE]) begin
        rule_refused = pwdata[BIT_MAP_ACTIVE] || !row_in_range || row_control ||
            map_data_illegal || switch_busy;
      end else begin
        rule_refused = (pwdata[BIT_MAP_ACTIVE] && !active_valid) || !row_in_range;
      end
      if (pwrite) access_kind = ACCESS_MAP;
    end else if (hit_q.ch_in_buffer) begin
      rule_refused = channel_in_en || !buffer_legal;
    end else if (hit_q.ch_out_buffer) begin
      rule_refused = channel_out_en || !buffer_legal;
    end else if (hit_q.plane_counter || hit_q.channel_counter) begin
      if (!pwrite) access_kind = ACCESS_COUNTER;
    end else if (!(hit_q.ctrl || hit_q.map_data || hit_q.lock_threshold ||
                   hit_q.unlock_threshold || hit_q.reacquire_threshold || hit_q.lock_cells ||
                   hit_q.holdover_slots || hit_q.int_status || hit_q.int_enable || hit_q.fill ||
                   hit_q.plane_ctrl || hit_q.plane_status || hit_q.ch_ctrl || hit_q.ch_status ||
                   hit_q.ch_conn_tag || hit_q.ch_expect_tag || hit_q.ch_delay ||
                   hit_q.ch_nominal || hit_q.ch_range || hit_q.ch_loop)) begin
      mapped = 1'b0;
    end
  end

  assign access_error = !mapped || (pwrite && (!full_strobe_q || read_only || rule_refused));

  // A switch write goes to the slot maps in the cycle it is decided, so its
  // acceptance is formed from its own rules alone
  assign switch_accept = pwrite && full_strobe_q && (hit_q.switch_frame || hit_q.switch_ctrl) &&
      !rule_refused;

endmodule
