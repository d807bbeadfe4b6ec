// ----------------------------------------------------------------------------
// eo_request_tracker.sv : request and credit counts for REQUEST_ERROR
// ----------------------------------------------------------------------------

class eo_request_tracker;
  localparam int unsigned COUNT_MASK = 32'hFFFF;
  localparam int unsigned HALF_RANGE = 32'h8000;
  localparam int          NEVER      = -(1 << 30);

  // The grants of slot t are applied after every update with an effect cycle
  // up to c(t + 1) - 2, which is 12 cycles before beat 0 of the departure that
  // carries them. A BE_RESET of the input in the eight cycles up to that point
  // leaves their grant counts alone.
  localparam int GRANT_APPLY  = 12;
  localparam int RESET_WINDOW = 8;
  localparam int HEADER_DELAY = 4;

  typedef enum int {
    UPDATE_RESET,
    UPDATE_HEADER,
    UPDATE_GRANT
  } update_kind_e;

  typedef struct {
    update_kind_e kind;
    int           effect;
    int           port;
    int           target;
    bit           request;
    bit           credit;
    int unsigned  count;
    int unsigned  credit_count;
    int           pin;
    bit           hidden;
  } update_t;

  typedef struct {
    int port;
    int pin;
  } request_error_t;

  int             ports;
  update_t        resets[$];
  update_t        headers[$];
  update_t        grants[$];

  // State of the element as the specification gives it
  int unsigned    req[];
  int unsigned    grant[];
  int             spread[];
  bit             waiting[];
  int unsigned    credit_base[];
  bit             credit_waiting[];
  int             last_reset[];

  // Results, taken by the counter monitor
  request_error_t errors[$];
  bit             unknown[];
  int             hidden_grants;
  int unsigned    largest_credit_step[];

  function new(int port_count);
    ports          = port_count;
    req            = new[ports * ports];
    grant          = new[ports * ports];
    spread         = new[ports * ports];
    waiting        = new[ports * ports];
    credit_base    = new[ports];
    credit_waiting = new[ports];
    last_reset     = new[ports];
    unknown        = new[ports];
    largest_credit_step = new[ports];
    start_epoch();
  endfunction

  function void start_epoch();
    resets.delete();
    headers.delete();
    grants.delete();
    errors.delete();
    foreach (req[k]) begin
      req[k]     = 0;
      grant[k]   = 0;
      spread[k]  = 0;
      waiting[k] = 1;
    end
    for (int p = 0; p < ports; p++) begin
      credit_base[p]    = 0;
      credit_waiting[p] = 1;
      last_reset[p]     = NEVER;
      unknown[p]        = 0;
      largest_credit_step[p] = 0;
    end
    hidden_grants = 0;
  endfunction

  // ==========================================================================
  // Events seen at the pins and on the bus
  // ==========================================================================

  static function update_t blank(update_kind_e kind);
    update_t item;
    item.kind         = kind;
    item.effect       = 0;
    item.port         = 0;
    item.target       = 0;
    item.request      = 0;
    item.credit       = 0;
    item.count        = 0;
    item.credit_count = 0;
    item.pin          = 0;
    item.hidden       = 0;
    return item;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function void header(int pin, int port, header_t bits);
    update_t item;
    item              = blank(UPDATE_HEADER);
    item.effect       = pin + HEADER_DELAY;
    item.port         = port;
    item.pin          = pin;
    item.request      = bits[122];
    item.credit       = bits[121];
    item.target       = int'(bits[60:56]);
    item.count        = int'(bits[55:40]);
    item.credit_count = int'(bits[39:24]);
    if (item.request || item.credit) headers.push_back(item);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function void best_effort_reset(int effect, int port);
    update_t item;
    item        = blank(UPDATE_RESET);
    item.effect = effect;
    item.port   = port;
    resets.push_back(item);
  endfunction

  // A grant whose carrying header did not reach the pins names no output
  function void granted(int departure, int input_port, int output_port, bit hidden);
    update_t item;
    item        = blank(UPDATE_GRANT);
    item.effect = departure - GRANT_APPLY;
    item.port   = input_port;
    item.target = output_port;
    item.hidden = hidden;
    grants.push_back(item);
  endfunction

  // ==========================================================================
  // Updates in the order of the specification
  // ==========================================================================

  // Every update with an effect cycle up to horizon has been seen
  function void advance(int horizon);
    forever begin
      update_t next;
      int      source;
      source = -1;
      if (resets.size() > 0 && resets[0].effect <= horizon) begin
        next   = resets[0];
        source = 0;
      end
      if (headers.size() > 0 && headers[0].effect <= horizon &&
          (source < 0 || headers[0].effect < next.effect)) begin
        next   = headers[0];
        source = 1;
      end
      if (grants.size() > 0 && grants[0].effect <= horizon &&
          (source < 0 || grants[0].effect < next.effect)) begin
        next   = grants[0];
        source = 2;
      end
      if (source < 0) return;
      case (source)
        0:       void'(resets.pop_front());
        1:       void'(headers.pop_front());
        default: void'(grants.pop_front());
      endcase
      apply(next);
    end
  endfunction

  function void flush();
    advance(1 << 30);
  endfunction

  function void apply(update_t item);
    case (item.kind)
      UPDATE_RESET:  apply_reset(item);
      UPDATE_HEADER: apply_header(item);
      default:       apply_grant(item);
    endcase
  endfunction

  function void apply_reset(update_t item);
    for (int j = 0; j < ports; j++) waiting[item.port * ports + j] = 1;
    credit_waiting[item.port] = 1;
    last_reset[item.port]     = item.effect;
  endfunction

  function void apply_header(update_t item);
    // Request count, outputs above PORTS - 1 ignored without an error
    if (item.request && item.target < ports) begin
      int index;
      bit back;
      bit lead_all;
      bit lead_any;
      index = item.port * ports + item.target;
      if (waiting[index]) begin
        req[index]     = item.count;
        grant[index]   = item.count;
        spread[index]  = 0;
        waiting[index] = 0;
      end else begin
        // A grant never passes the request count, so the hidden grants a
        // pair may hold are at most its outstanding count
        back     = ((item.count - req[index]) & COUNT_MASK) >= HALF_RANGE;
        lead_all = 1;
        lead_any = 0;
        if (spread[index] > int'((req[index] - grant[index]) & COUNT_MASK)) begin
          spread[index] = int'((req[index] - grant[index]) & COUNT_MASK);
        end
        for (int extra = 0; extra <= spread[index]; extra++) begin
          bit lead;
          lead     = ((item.count - grant[index] - extra) & COUNT_MASK) >= HALF_RANGE;
          lead_all &= lead;
          lead_any |= lead;
        end
        if (back || lead_all) begin
          errors.push_back('{port: item.port, pin: item.pin});
        end else if (lead_any) begin
          unknown[item.port] = 1;
        end else begin
          req[index] = item.count;
        end
      end
    end

    // Credit count
    if (item.credit) begin
      if (credit_waiting[item.port]) begin
        credit_base[item.port]    = item.credit_count;
        credit_waiting[item.port] = 0;
      end else if (((item.credit_count - credit_base[item.port]) & COUNT_MASK) >= HALF_RANGE) begin
        errors.push_back('{port: item.port, pin: item.pin});
      end else begin
        int unsigned step;
        step = (item.credit_count - credit_base[item.port]) & COUNT_MASK;
        if (step > largest_credit_step[item.port]) largest_credit_step[item.port] = step;
        credit_base[item.port] = item.credit_count;
      end
    end
  endfunction

  function void apply_grant(update_t item);
    if (last_reset[item.port] > item.effect - RESET_WINDOW) return;
    if (item.hidden) begin
      // Only a pair with a cell outstanding can have taken the hidden grant
      hidden_grants++;
      for (int j = 0; j < ports; j++) begin
        int index;
        int unsigned outstanding;
        index       = item.port * ports + j;
        outstanding = (req[index] - grant[index]) & COUNT_MASK;
        if (!waiting[index] && outstanding != 0 && outstanding < HALF_RANGE) spread[index]++;
      end
    end else if (!waiting[item.port * ports + item.target]) begin
      grant[item.port * ports + item.target] = (grant[item.port * ports + item.target] + 1) &
                                                COUNT_MASK;
    end
  endfunction
endclass
