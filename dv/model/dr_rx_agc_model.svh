// Receive gain control model, one path
class dr_rx_agc_model;

  localparam int unsigned OUT_DELAY = 5;
  localparam int unsigned DECISION_DELAY = 6;
  localparam int unsigned CODE_MAX = DR_ATTEN_MAX;
  localparam int unsigned BLOCK_LOG2_MIN = 4;
  localparam int unsigned HOLDOFF_EXTRA = 7;
  localparam longint HISTORY = 300;

  // Compensation queue depth from the bound on code changes in 255 cycles
  localparam int unsigned QUEUE_RELEASES = 33;
  localparam int unsigned QUEUE_MANUAL_CODES = 6;
  localparam int unsigned QUEUE_SPAN = 255;
  localparam longint NEVER = -(64'sd1 <<< 40);

  typedef struct {
    dr_rx_side_t side;
    dr_iq_t      adc[DR_LANES];
    bit          valid;
    bit          overrange;
  } input_t;

  static int unsigned mantissa[DR_ATTEN_MAX+1];
  static int unsigned shift[DR_ATTEN_MAX+1];
  static bit tables_ready = 0;

  // Registers between the unit and the converter
  int unsigned  port_delay;

  // Input cycles and the per-cycle values later cycles look back at
  longint       now;
  input_t       inputs[longint];
  bit           commit_at[longint];
  int unsigned  latency_at[longint];
  int unsigned  code_at[longint];

  // Code changes as the converter sees them, oldest first, with the
  // rx_atten cycle of each change. A change that finds the queue full pushes
  // the oldest one out into the base code.
  int unsigned  queue_depth;
  longint       change_cycle[$];
  int unsigned  change_code[$];
  int unsigned  base_code;
  longint       pushed_out;
  int unsigned  base_at[longint];
  longint       pushed_out_at[longint];

  // Control state
  int unsigned  code;
  int unsigned  quiet;
  bit           due;
  bit           overload_bit;
  longint       holdoff_end;

  // Block in progress
  longint       block_samples;
  longint       block_peak;
  longint       block_sum;

  // Registered event pulses of the next cycle
  dr_rx_event_t events_next;

  // Counts for the testbench, base_pairs being the counted input cycles
  // that the base code took from a different exact code
  longint       attacks;
  longint       releases;
  longint       overloads;
  longint       hits;
  longint       valid_drops;
  longint       blocks;
  longint       base_pairs;

  function new(int unsigned delay = 0);
    port_delay = delay;
    queue_depth = QUEUE_RELEASES + (QUEUE_SPAN - 1) / (delay + 15) + 1 + QUEUE_MANUAL_CODES;
    build_tables();
    reset();
  endfunction

  // The compensation 10^(c/40) as a mantissa and shift, from its definition
  static function void build_tables();
    if (tables_ready) return;
    for (int c = 0; c <= CODE_MAX; c++) begin
      real gain;
      int exponent;
      gain = 10.0 ** (real'(c) / 40.0);
      exponent = 0;
      while (2.0 ** (exponent + 1) <= gain) exponent++;
      mantissa[c] = int'($floor(gain * 2.0 ** (15 - exponent) + 0.5));
      shift[c] = 15 - exponent;
    end
    tables_ready = 1;
  endfunction

  static function dr_rx_real_t compensate(dr_real_t x, int unsigned c);
    longint product;
    product = longint'(x) * longint'(mantissa[c]);
    return dr_rx_real_t'((product + (64'sd1 <<< (shift[c] - 1))) >>> shift[c]);
  endfunction

  static function int unsigned block_log2(dr_agc_cfg_t cfg);
    return (cfg.block_log2 < BLOCK_LOG2_MIN) ? BLOCK_LOG2_MIN : int'(cfg.block_log2);
  endfunction

  function longint holdoff(dr_agc_cfg_t cfg);
    return longint'(cfg.analog_latency) + port_delay + (64'sd1 <<< (block_log2(cfg) - 1)) +
        HOLDOFF_EXTRA;
  endfunction

  // The first cycle after reset is cycle 0
  function void reset();
    now = 0;
    inputs.delete();
    commit_at.delete();
    latency_at.delete();
    code_at.delete();
    change_cycle.delete();
    change_code.delete();
    base_code = 0;
    pushed_out = NEVER;
    base_at.delete();
    pushed_out_at.delete();
    code = 0;
    quiet = 0;
    due = 0;
    overload_bit = 0;
    holdoff_end = NEVER;
    discard_block();
    events_next = '0;
    attacks = 0;
    releases = 0;
    overloads = 0;
    hits = 0;
    valid_drops = 0;
    blocks = 0;
    base_pairs = 0;
  endfunction

  local function void discard_block();
    block_samples = 0;
    block_peak = 0;
    block_sum = 0;
  endfunction

  function int unsigned code_of(longint cycle);
    return code_at.exists(cycle) ? code_at[cycle] : 0;
  endfunction

  local function bit counted(longint t);
    return inputs.exists(t) && inputs[t].side.window && inputs[t].valid;
  endfunction

  // Input cycles before the end of reset are never live
  local function bit live(longint t);
    if (t < 0) return 0;
    for (longint k = t + 1; k <= t + DECISION_DELAY; k++)
      if (commit_at.exists(k) && commit_at[k]) return 0;
    return 1;
  endfunction

  // The code the converter sees in cycle u enters the queue when it differs
  // from the newest code the queue knows
  local function void queue_change(longint u);
    int unsigned seen;
    int unsigned latest;
    seen = code_of(u - port_delay);
    latest = (change_code.size() > 0) ? change_code[$] : base_code;
    if (seen != latest) begin
      change_cycle.push_back(u - port_delay);
      change_code.push_back(seen);
      if (change_code.size() > queue_depth) begin
        pushed_out = change_cycle.pop_front();
        base_code  = change_code.pop_front();
      end
    end
    base_at[u] = base_code;
    pushed_out_at[u] = pushed_out;
  endfunction

  // Pair on out for input cycle t. Its exact code is rx_atten of cycle
  // t - L - D, unless a change after that cycle was pushed out by cycle t,
  // which leaves the base code of cycle t.
  local function dr_rx_pair_t output_of(longint t);
    dr_rx_pair_t pair;
    int unsigned c;
    longint latency;
    longint source;
    pair = '0;
    if (!inputs.exists(t)) return pair;
    latency = latency_at.exists(t + 1) ? latency_at[t+1] : 0;
    source = t - latency - port_delay;
    c = code_of(source);
    if (source < pushed_out_at[t]) begin
      if (counted(t) && c != base_at[t]) base_pairs++;
      c = base_at[t];
    end
    pair.side = inputs[t].side;
    if (counted(t)) begin
      for (int lane = 0; lane < DR_LANES; lane++) begin
        pair.lane[lane].i = compensate(inputs[t].adc[lane].i, c);
        pair.lane[lane].q = compensate(inputs[t].adc[lane].q, c);
      end
    end
    return pair;
  endfunction

  // Decision of input cycle t in cycle t + 6
  local function void decide(longint t, dr_agc_cfg_t cfg, bit enable, bit continuous, bit commit);
    bit is_live;
    bit is_counted;
    bit hit;
    bit close;
    bit ends;
    bit high;
    bit is_quiet;
    bit trigger;
    int unsigned log2;
    longint d;
    d = t + DECISION_DELAY;
    events_next = '0;
    is_live = live(t);
    is_counted = counted(t);
    hit = is_counted && inputs[t].overrange;
    close = inputs.exists(t - 1) && inputs[t-1].side.window && !inputs[t].side.window;
    log2 = block_log2(cfg);

    // Block meter
    ends = 0;
    high = 0;
    is_quiet = 0;
    if (commit) discard_block();
    if (is_counted && is_live) begin
      for (int lane = 0; lane < DR_LANES; lane++) begin
        longint p;
        p = dr_model_math::power(inputs[t].adc[lane]);
        if (p > block_peak) block_peak = p;
        block_sum += p;
      end
      block_samples += DR_LANES;
      if (block_samples == (64'sd1 <<< log2)) begin
        ends = 1;
        blocks++;
        high = block_peak > longint'(cfg.high_threshold);
        is_quiet = block_sum < (longint'(cfg.low_threshold) <<< log2);
        discard_block();
      end
    end
    trigger = is_live && (hit || (ends && high));

    // Events independent of the control rules
    if (enable) begin
      events_next.adc_overrange = hit;
      events_next.valid_drop = inputs.exists(t - 1) && inputs[t-1].valid && !inputs[t].valid;
      if (hit) hits++;
      if (events_next.valid_drop) valid_drops++;
    end

    // Control rules, the first that applies
    if (commit) begin
      quiet = 0;
      due = 0;
      overload_bit = 0;
      if (enable && cfg.manual) code = cfg.manual_code;
    end else if (!enable) begin
      quiet = 0;
      due = 0;
    end else if (cfg.manual) begin
      code = cfg.manual_code;
      quiet = 0;
      due = 0;
    end else if (trigger) begin
      quiet = 0;
      due = 0;
      if (d >= holdoff_end) begin
        holdoff_end = d + holdoff(cfg);
        if (code < CODE_MAX) begin
          code = (code + cfg.attack_step > CODE_MAX) ? CODE_MAX : code + cfg.attack_step;
          events_next.attack = 1;
          attacks++;
        end else begin
          events_next.overload = 1;
          overload_bit = 1;
          overloads++;
        end
      end
    end else begin
      int unsigned needed;
      needed = (cfg.quiet_blocks == 0) ? 1 : cfg.quiet_blocks;
      if (ends) begin
        if (is_quiet) quiet++;
        else quiet = 0;
        if (quiet >= needed) begin
          quiet = 0;
          due = 1;
        end
      end
      if (due && ((continuous && ends) || (!continuous && close))) begin
        due = 0;
        if (code > 0) begin
          code = (code > cfg.release_step) ? code - cfg.release_step : 0;
          events_next.release_step = 1;
          overload_bit = 0;
          releases++;
        end
      end
    end
  endfunction

  // One cycle: the outputs of the cycle from the state it starts with, then
  // the inputs of the cycle and the decision of input cycle now - 6, which
  // lies before the end of reset in the first six cycles
  function void step(dr_agc_cfg_t cfg, bit enable, bit continuous, bit commit, dr_rx_side_t side,
                     dr_iq_t adc[DR_LANES], bit adc_valid, bit adc_overrange,
                     output dr_rx_pair_t out, output logic [DR_ATTEN_W-1:0] atten,
                     output dr_rx_event_t events, output dr_rx_status_t status);
    longint u;
    u = now;

    atten = DR_ATTEN_W'(code);
    code_at[u] = code;
    queue_change(u);
    status.atten = DR_ATTEN_W'(code);
    status.overload = overload_bit;
    events = events_next;
    events_next = '0;

    inputs[u].side = side;
    inputs[u].adc = adc;
    inputs[u].valid = adc_valid;
    inputs[u].overrange = adc_overrange;
    commit_at[u] = commit;
    latency_at[u] = cfg.analog_latency;

    out = (u >= OUT_DELAY) ? output_of(u - OUT_DELAY) : '0;
    decide(u - DECISION_DELAY, cfg, enable, continuous, commit);

    if (inputs.exists(u - HISTORY)) inputs.delete(u - HISTORY);
    if (commit_at.exists(u - HISTORY)) commit_at.delete(u - HISTORY);
    if (latency_at.exists(u - HISTORY)) latency_at.delete(u - HISTORY);
    if (code_at.exists(u - HISTORY)) code_at.delete(u - HISTORY);
    if (base_at.exists(u - HISTORY)) base_at.delete(u - HISTORY);
    if (pushed_out_at.exists(u - HISTORY)) pushed_out_at.delete(u - HISTORY);
    now++;
  endfunction

endclass
