// ----------------------------------------------------------------------------
// eo_fa_playout_arbiter.sv : due backlogs, played counts and round-robin pick
// ----------------------------------------------------------------------------

module eo_fa_playout_arbiter #(
    parameter int CHANNELS = eo_fa_pkg::NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Channel enables
    input logic [CHANNELS-1:0] out_en,

    // NCO steps
    input logic [              CHANNELS-1:0] tick,
    input logic                              load,
    input logic [  eo_fa_pkg::CHANNEL_W-1:0] load_channel,
    input logic [eo_fa_pkg::PHASE_INT_W-1:0] load_phase,

    // Acquisition
    input logic                             acquire,
    input logic [ eo_fa_pkg::CHANNEL_W-1:0] acquire_channel,
    input logic [eo_fa_pkg::WORD_NUM_W-1:0] acquire_count,

    // Channel state
    output logic [CHANNELS-1:0][eo_fa_pkg::WORD_NUM_W-1:0] played,

    // Pick of this cycle
    output logic [CHANNELS-1:0] grant
);
  import eo_fa_pkg::*;

  // ==========================================================================
  // Round-robin pick
  // ==========================================================================
  // The pointer is kept as a mask of the channels at or after it. An empty
  // mask stands for pointer 0, since the unmasked search then decides.

  logic [CHANNELS-1:0][WORD_NUM_W-1:0] played_q;
  logic [CHANNELS-1:0][WORD_NUM_W-1:0] backlog_q;
  logic [CHANNELS-1:0]                 due_q;

  logic [CHANNELS-1:0]                 request;
  logic [CHANNELS-1:0]                 pointer_mask_q;
  logic [CHANNELS-1:0]                 masked;
  logic [CHANNELS-1:0]                 masked_reach;
  logic [CHANNELS-1:0]                 request_reach;
  logic [CHANNELS-1:0]                 chosen_reach;

  assign request = due_q & out_en;
  assign masked  = request & pointer_mask_q;

  // Each reach vector has every bit at or above the lowest request set
  always_comb begin
    masked_reach  = masked;
    request_reach = request;
    for (int span = 1; span < CHANNELS; span = span * 2) begin
      masked_reach  = masked_reach | (masked_reach << span);
      request_reach = request_reach | (request_reach << span);
    end
  end

  assign chosen_reach = masked_reach[CHANNELS-1] ? masked_reach : request_reach;
  assign grant        = chosen_reach & ~(chosen_reach << 1);

  always_ff @(posedge clk) begin
    if (!rst_n) pointer_mask_q <= '1;
    else if (request != '0) pointer_mask_q <= chosen_reach << 1;
  end

  // ==========================================================================
  // Channel counts
  // ==========================================================================
  // The pick arrives late in the cycle, so both outcomes of every channel
  // are formed first and the grant only selects.

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    logic                  acquire_hit;
    logic                  load_hit;
    logic                  held;
    logic [WORD_NUM_W-1:0] from_load;
    logic [WORD_NUM_W-1:0] from_tick;
    logic [WORD_NUM_W-1:0] source;
    logic [WORD_NUM_W-1:0] source_less;
    logic                  source_due;
    logic                  source_less_due;

    assign acquire_hit     = acquire && acquire_channel == CHANNEL_W'(channel);
    assign load_hit        = load && load_channel == CHANNEL_W'(channel);
    assign held            = acquire_hit || !out_en[channel];

    // Backlog of the next cycle without and with the pick
    assign from_load       = load_phase - played_q[channel];
    assign from_tick       = backlog_q[channel] + WORD_NUM_W'(tick[channel]);
    assign source          = load_hit ? from_load : from_tick;
    assign source_less     = source - 1'b1;
    assign source_due      = !source[WORD_NUM_W-1] && source != '0;
    assign source_less_due = !source_less[WORD_NUM_W-1] && source_less != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        played_q[channel]  <= '0;
        backlog_q[channel] <= '0;
        due_q[channel]     <= 1'b0;
      end else begin
        if (acquire_hit) played_q[channel] <= acquire_count;
        else if (grant[channel]) played_q[channel] <= played_q[channel] + 1'b1;

        if (held) begin
          backlog_q[channel] <= '0;
          due_q[channel]     <= 1'b0;
        end else if (grant[channel]) begin
          backlog_q[channel] <= source_less;
          due_q[channel]     <= source_less_due;
        end else begin
          backlog_q[channel] <= source;
          due_q[channel]     <= source_due;
        end
      end
    end
  end

  assign played = played_q;

endmodule
