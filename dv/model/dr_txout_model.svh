// Output stage model, one path
class dr_txout_model;

  localparam int unsigned LATENCY = DR_LAT_TXOUT;
  localparam int unsigned RAMP_ENTRIES = 512;
  localparam int unsigned PROTECT_CYCLES = 8;
  localparam int unsigned BLOCK_CYCLES = 1024;
  localparam int unsigned BLOCK_HISTORY = 16;
  localparam int unsigned AVG_UPDATE_DELAY = 18;
  localparam int unsigned PAIR_EXCHANGE_CYCLES = 3;

  typedef struct {
    longint          index;
    longint unsigned value;
  } meter_update_t;

  static int unsigned ramp_table[RAMP_ENTRIES];
  static bit table_ready = 0;

  dr_pair_t held;
  dr_pair_t gained[$];
  longint unsigned recent_power[$];
  bit protect;
  longint unsigned window_sum_before;

  // Window sums of the last three cycles, oldest first, for the pair compare
  longint unsigned recent_sums[$];
  bit protect_event;
  longint saturations;
  longint protect_events;
  longint unsigned window_sum_max;

  // Power meters, indexed by cycles since reset (dac_valid is high from 1)
  longint          cycle_index;
  longint unsigned block_sum;
  int unsigned     block_cycles;
  longint unsigned block_sums[$];
  meter_update_t   avg_updates[$];
  longint unsigned meter_peak;

  // Larger power of each cycle, kept only while record_peaks is set, for
  // clearing reads in traffic. peak_from is the first index the next read
  // covers.
  bit              record_peaks;
  longint unsigned cycle_peak[longint];
  longint          peak_from;

  function new();
    if (!table_ready) begin
      for (int u = 0; u < RAMP_ENTRIES; u++)
        ramp_table[u] = int'($floor(32768.0 * (1.0 - $cos(3.141592653589793 * u / 512.0)) / 2.0
                                   + 0.5));
      table_ready = 1;
    end
    reset();
  endfunction

  function void reset();
    held = '0;
    gained.delete();
    recent_power.delete();
    repeat (LATENCY - 1) gained.push_back('0);
    repeat (PROTECT_CYCLES) recent_power.push_back(0);
    protect = 0;
    window_sum_before = 0;
    recent_sums.delete();
    repeat (PAIR_EXCHANGE_CYCLES) recent_sums.push_back(0);
    protect_event = 0;
    saturations = 0;
    protect_events = 0;
    window_sum_max = 0;
    cycle_index = 0;
    block_sum = 0;
    block_cycles = 0;
    block_sums.delete();
    avg_updates.delete();
    meter_peak = 0;
    cycle_peak.delete();
    peak_from = 0;
  endfunction

  // METER_AVG as the meter shows it in a cycle, and whether an update falls
  // within margin cycles around it
  function longint unsigned meter_avg_at(longint index, int unsigned margin,
                                         output bit near_update);
    longint unsigned value;
    value = 0;
    near_update = 0;
    foreach (avg_updates[i]) begin
      if (avg_updates[i].index <= index) value = avg_updates[i].value;
      if (avg_updates[i].index <= index + margin && avg_updates[i].index + margin >= index)
        near_update = 1;
    end
    return value;
  endfunction

  // A clearing read of METER_PEAK, made while dac_data is zero
  function longint unsigned take_peak();
    longint unsigned value;
    value = meter_peak;
    meter_peak = 0;
    return value;
  endfunction

  // A clearing read of METER_PEAK that samples the meter at index. It sees
  // the cycles before index back to the previous clearing read's sample, and
  // the cycle at index counts toward the next read.
  function longint unsigned peak_read_at(longint index);
    longint unsigned value;
    longint done[$];
    value = 0;
    foreach (cycle_peak[k]) begin
      if (k >= peak_from && k < index && cycle_peak[k] > value) value = cycle_peak[k];
      if (k < index) done.push_back(k);
    end
    foreach (done[i]) cycle_peak.delete(done[i]);
    peak_from = index;
    return value;
  endfunction

  local function void meters(dr_pair_t out, dr_txout_cfg_t cfg);
    longint unsigned power[DR_LANES];
    if (cycle_index >= 1) begin
      foreach (power[lane]) power[lane] = dr_model_math::power(out.lane[lane]);
      block_sum += power[0] + power[1];
      block_cycles++;
      if (power[0] > meter_peak) meter_peak = power[0];
      if (power[1] > meter_peak) meter_peak = power[1];
      if (record_peaks) cycle_peak[cycle_index] = (power[0] > power[1]) ? power[0] : power[1];

      // A full block updates the average 18 cycles later
      if (block_cycles == BLOCK_CYCLES) begin
        int unsigned log2;
        longint unsigned sum;
        log2 = (cfg.meter_log2 > 4) ? 4 : cfg.meter_log2;
        block_sums.push_front(block_sum);
        if (block_sums.size() > BLOCK_HISTORY) void'(block_sums.pop_back());
        sum = 0;
        for (int j = 0; j < (1 << log2) && j < block_sums.size(); j++) sum += block_sums[j];
        avg_updates.push_back('{index: cycle_index + AVG_UPDATE_DELAY, value: sum >> (11 + log2)});
        if (avg_updates.size() > 8) void'(avg_updates.pop_front());
        block_sum = 0;
        block_cycles = 0;
      end
    end
    cycle_index++;
  endfunction

  static function int unsigned ramp_weight(dr_side_t side, int lane);
    int unsigned log2;
    int unsigned length;
    int unsigned j;
    int unsigned index;
    log2 = side.ramp_log2;
    if (log2 < 1 || log2 > 8) return 32768;
    length = 1 << log2;
    j = 2 * side.ramp_step + lane;
    case (side.ramp)
      DR_RAMP_UP: index = ((2 * j + 1) << (8 - log2)) % RAMP_ENTRIES;
      DR_RAMP_DOWN: index = ((2 * length - 1 - 2 * j) << (8 - log2)) % RAMP_ENTRIES;
      default: return 32768;
    endcase
    return ramp_table[index];
  endfunction

  local function dr_pair_t apply(dr_pair_t in, longint unsigned gain);
    dr_pair_t out;
    bit clipped;
    out = in;
    clipped = 0;
    for (int lane = 0; lane < DR_LANES; lane++) begin
      longint gi;
      longint gq;
      longint weight;
      gi = dr_model_math::round_shift(longint'(in.lane[lane].i) * longint'(gain), 14);
      gq = dr_model_math::round_shift(longint'(in.lane[lane].q) * longint'(gain), 14);
      clipped |= dr_model_math::saturates(gi, 16) || dr_model_math::saturates(gq, 16);
      gi = dr_model_math::sat16(gi);
      gq = dr_model_math::sat16(gq);
      weight = longint'(ramp_weight(in.side, lane));
      gi = dr_model_math::round_shift(gi * weight, 15);
      gq = dr_model_math::round_shift(gq * weight, 15);
      out.lane[lane] = in.side.window ? dr_model_math::make_iq(gi, gq) : '0;
    end
    if (clipped && in.side.window) saturations++;
    return out;
  endfunction

  // Own window sum that the partner compares in the coming step, sent through
  // our pair_power flop and its input register
  function longint unsigned exchanged_sum();
    return recent_sums[0];
  endfunction

  // The gain of the pair that came in the previous cycle is chosen now, with
  // this cycle's protect and configuration. protect_clear acts after the step.
  // In pair mode the sum of both windows that completed three cycles ago is
  // compared with the even path's threshold instead of the own rule.
  function dr_pair_t step(dr_pair_t in, dr_txout_cfg_t cfg, bit protect_clear,
                          bit pair_mode = 0, longint unsigned partner_sum = 0,
                          logic [31:0] pair_threshold = 0);
    dr_pair_t out;
    longint unsigned window_sum;
    bit trip;

    gained.push_back(apply(held, protect ? cfg.backoff_gain : cfg.gain));
    held = in;
    out = gained.pop_front();

    // Power over the last eight cycles on dac_data
    recent_power.push_back(dr_model_math::power(out.lane[0]) + dr_model_math::power(out.lane[1]));
    void'(recent_power.pop_front());
    window_sum = 0;
    foreach (recent_power[i]) window_sum += recent_power[i];
    if (window_sum > window_sum_max) window_sum_max = window_sum;

    // The sum of the previous cycle is compared with this cycle's threshold,
    // which matters when a commit sets the threshold under a high sum
    if (pair_mode)
      trip = pair_threshold != 0 &&
          recent_sums[0] + partner_sum > 16 * longint'(pair_threshold);
    else
      trip = cfg.protect_threshold != 0 &&
          window_sum_before > 16 * longint'(cfg.protect_threshold);
    protect_event = trip && (!protect || protect_clear);
    if (protect_event) protect_events++;
    protect = trip || (protect && !protect_clear);
    window_sum_before = window_sum;
    recent_sums.push_back(window_sum);
    void'(recent_sums.pop_front());
    meters(out, cfg);
    return out;
  endfunction

endclass
