// ----------------------------------------------------------------------------
// eo_fa_csr_channels.sv : channel registers, alarms and read multiplexer
// ----------------------------------------------------------------------------

module eo_fa_csr_channels #(
    parameter  int CHANNELS         = eo_fa_pkg::NUM_CHANNELS,
    localparam int CHANNEL_SELECT_W = $clog2(CHANNELS)
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic                                       setup,
    input  logic [               CHANNEL_SELECT_W-1:0] setup_channel,
    input  logic [eo_fa_csr_pkg::REGISTER_INDEX_W-1:0] setup_register,
    input  logic                                       write,
    input  logic [                               31:0] write_data,
    output logic [                               31:0] read_data,
    output logic                                       selected_in_en,
    output logic                                       selected_out_en,

    // Settings
    output logic [CHANNELS-1:0]                         in_en,
    output logic [CHANNELS-1:0]                         out_en,
    output logic [CHANNELS-1:0][ eo_fa_pkg::BASE_W-1:0] in_base,
    output logic [CHANNELS-1:0][ eo_fa_pkg::SIZE_W-1:0] in_size,
    output logic [CHANNELS-1:0][ eo_fa_pkg::BASE_W-1:0] out_base,
    output logic [CHANNELS-1:0][ eo_fa_pkg::SIZE_W-1:0] out_size,
    output logic [CHANNELS-1:0][     eo_pkg::TAG_W-1:0] conn_tag,
    output logic [CHANNELS-1:0][     eo_pkg::TAG_W-1:0] expect_tag,
    output logic [CHANNELS-1:0][eo_fa_pkg::DELAY_W-1:0] delay,
    output logic [CHANNELS-1:0][ eo_fa_pkg::FREQ_W-1:0] nominal,
    output logic [CHANNELS-1:0][ eo_fa_pkg::FREQ_W-1:0] range,
    output logic [CHANNELS-1:0][eo_fa_pkg::SHIFT_W-1:0] kp,
    output logic [CHANNELS-1:0][eo_fa_pkg::SHIFT_W-1:0] ki,

    // Status
    input logic [CHANNELS-1:0]                            acquired,
    input logic [CHANNELS-1:0]                            locked,
    input logic [CHANNELS-1:0]                            holdover,
    input logic [CHANNELS-1:0][    eo_fa_pkg::FREQ_W-1:0] frequency,
    input logic [CHANNELS-1:0][   eo_fa_pkg::LEVEL_W-1:0] level,
    input logic [CHANNELS-1:0][eo_fa_pkg::WORD_NUM_W-1:0] expected,
    input logic [CHANNELS-1:0][eo_fa_pkg::WORD_NUM_W-1:0] played,

    // Alarms
    input  logic [CHANNELS-1:0][eo_fa_csr_pkg::CHANNEL_ALARMS-1:0] alarm_event,
    output logic                                                   any_alarm,
    output logic                                                   any_alarm_next
);
  import eo_pkg::*;
  import eo_fa_pkg::*;
  import eo_fa_csr_pkg::*;

  typedef logic [CHANNEL_SELECT_W-1:0] channel_select_t;

  // ==========================================================================
  // Settings
  // ==========================================================================

  channel_select_t                        channel_q;
  logic            [REGISTER_INDEX_W-1:0] register_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_en      <= '0;
      out_en     <= '0;
      in_base    <= '0;
      in_size    <= '0;
      out_base   <= '0;
      out_size   <= '0;
      conn_tag   <= '0;
      expect_tag <= '0;
      delay      <= '0;
      nominal    <= '0;
      range      <= '0;
      kp         <= '0;
      ki         <= '0;
    end else if (write) begin
      case (register_q)
        REG_CH_CTRL: begin
          in_en[channel_q]  <= write_data[BIT_IN_EN];
          out_en[channel_q] <= write_data[BIT_OUT_EN];
        end
        REG_CH_IN_BUFFER: begin
          in_base[channel_q] <= write_data[BASE_W-1:0];
          in_size[channel_q] <= write_data[BUFFER_SIZE_LSB+:SIZE_W];
        end
        REG_CH_OUT_BUFFER: begin
          out_base[channel_q] <= write_data[BASE_W-1:0];
          out_size[channel_q] <= write_data[BUFFER_SIZE_LSB+:SIZE_W];
        end
        REG_CH_CONN_TAG:   conn_tag[channel_q] <= write_data[TAG_W-1:0];
        REG_CH_EXPECT_TAG: expect_tag[channel_q] <= write_data[TAG_W-1:0];
        REG_CH_DELAY:      delay[channel_q] <= write_data[DELAY_W-1:0];
        REG_CH_NOMINAL:    nominal[channel_q] <= write_data[FREQ_W-1:0];
        REG_CH_RANGE:      range[channel_q] <= write_data[FREQ_W-1:0];
        REG_CH_LOOP: begin
          kp[channel_q] <= write_data[SHIFT_W-1:0];
          ki[channel_q] <= write_data[LOOP_KI_LSB+:SHIFT_W];
        end
        default:           ;
      endcase
    end
  end

  // ==========================================================================
  // Alarms
  // ==========================================================================

  logic [CHANNELS-1:0][CHANNEL_ALARMS-1:0] alarm;
  logic [CHANNELS-1:0][CHANNEL_ALARMS-1:0] alarm_next;

  eo_fa_csr_alarms #(
      .UNITS (CHANNELS),
      .ALARMS(CHANNEL_ALARMS)
  ) u_alarms (
      .clk           (clk),
      .rst_n         (rst_n),
      .alarm_event   (alarm_event),
      .clear         (write && register_q == REG_CH_STATUS),
      .clear_unit    (channel_q),
      .clear_bits    (write_data[CHANNEL_ALARM_LSB+:CHANNEL_ALARMS]),
      .alarm         (alarm),
      .alarm_next    (alarm_next),
      .any_alarm     (any_alarm),
      .any_alarm_next(any_alarm_next)
  );

  logic unused_alarm;
  assign unused_alarm = ^alarm;

  // ==========================================================================
  // Read multiplexer
  // ==========================================================================
  // The channel is known from the setup cycle, so the settings, the frequency
  // register and the counts are selected there and registered. CH_FREQ then
  // returns f_c of the first access cycle, which the frequency register holds
  // one cycle ahead. Status bits and alarms, which must include the events of
  // the first access cycle, take a second selection in that cycle from the
  // registered channel.

  typedef struct packed {
    logic                  in_en;
    logic                  out_en;
    logic [BASE_W-1:0]     in_base;
    logic [SIZE_W-1:0]     in_size;
    logic [BASE_W-1:0]     out_base;
    logic [SIZE_W-1:0]     out_size;
    logic [TAG_W-1:0]      conn_tag;
    logic [TAG_W-1:0]      expect_tag;
    logic [DELAY_W-1:0]    delay;
    logic [FREQ_W-1:0]     nominal;
    logic [FREQ_W-1:0]     range;
    logic [SHIFT_W-1:0]    kp;
    logic [SHIFT_W-1:0]    ki;
    logic [FREQ_W-1:0]     frequency;
    logic [LEVEL_W-1:0]    level;
    logic [WORD_NUM_W-1:0] expected;
    logic [WORD_NUM_W-1:0] played;
  } view_t;

  view_t [CHANNELS-1:0] view;
  view_t                view_q;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_view
    assign view[channel] = '{
            in_en: in_en[channel],
            out_en: out_en[channel],
            in_base: in_base[channel],
            in_size: in_size[channel],
            out_base: out_base[channel],
            out_size: out_size[channel],
            conn_tag: conn_tag[channel],
            expect_tag: expect_tag[channel],
            delay: delay[channel],
            nominal: nominal[channel],
            range: range[channel],
            kp: kp[channel],
            ki: ki[channel],
            frequency: frequency[channel],
            level: level[channel],
            expected: expected[channel],
            played: played[channel]
        };
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      channel_q  <= setup_channel;
      register_q <= setup_register;
      view_q     <= view[setup_channel];
    end
  end

  assign selected_in_en  = view_q.in_en;
  assign selected_out_en = view_q.out_en;

  logic [CHANNEL_ALARMS-1:0] status_alarms;
  logic                      status_acquired;
  logic                      status_locked;
  logic                      status_holdover;
  logic [    WORD_NUM_W-1:0] span;

  assign status_alarms   = alarm_next[channel_q];
  assign status_acquired = acquired[channel_q];
  assign status_locked   = locked[channel_q];
  assign status_holdover = holdover[channel_q];
  assign span            = view_q.expected - view_q.played;

  always_comb begin
    read_data = '0;
    case (register_q)
      REG_CH_CTRL: begin
        read_data[BIT_IN_EN]  = view_q.in_en;
        read_data[BIT_OUT_EN] = view_q.out_en;
      end
      REG_CH_STATUS: begin
        read_data[BIT_ACQUIRED]                      = status_acquired;
        read_data[BIT_LOCKED]                        = status_locked;
        read_data[BIT_HOLDOVER]                      = status_holdover;
        read_data[CHANNEL_ALARM_LSB+:CHANNEL_ALARMS] = status_alarms;
      end
      REG_CH_IN_BUFFER: begin
        read_data[BASE_W-1:0]              = view_q.in_base;
        read_data[BUFFER_SIZE_LSB+:SIZE_W] = view_q.in_size;
      end
      REG_CH_OUT_BUFFER: begin
        read_data[BASE_W-1:0]              = view_q.out_base;
        read_data[BUFFER_SIZE_LSB+:SIZE_W] = view_q.out_size;
      end
      REG_CH_CONN_TAG:   read_data[TAG_W-1:0] = view_q.conn_tag;
      REG_CH_EXPECT_TAG: read_data[TAG_W-1:0] = view_q.expect_tag;
      REG_CH_DELAY:      read_data[DELAY_W-1:0] = view_q.delay;
      REG_CH_NOMINAL:    read_data[FREQ_W-1:0] = view_q.nominal;
      REG_CH_RANGE:      read_data[FREQ_W-1:0] = view_q.range;
      REG_CH_LOOP: begin
        read_data[SHIFT_W-1:0]          = view_q.kp;
        read_data[LOOP_KI_LSB+:SHIFT_W] = view_q.ki;
      end
      REG_CH_FREQ:       read_data[FREQ_W-1:0] = view_q.frequency;
      REG_CH_LEVEL: begin
        read_data[LEVEL_W-1:0]                = view_q.level;
        read_data[LEVEL_SPAN_LSB+:WORD_NUM_W] = span;
      end
      default:           ;
    endcase
  end

endmodule
