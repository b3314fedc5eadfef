// Output stage model, one path
class dr_txout_model;

  localparam int unsigned LATENCY = DR_LAT_TXOUT;
  localparam int unsigned RAMP_ENTRIES = 512;
  localparam int unsigned PROTECT_CYCLES = 8;

  static int unsigned ramp_table[RAMP_ENTRIES];
  static bit table_ready = 0;

  dr_pair_t held;
  dr_pair_t gained[$];
  longint unsigned recent_power[$];
  bit protect;
  bit trip_delayed;
  bit protect_event;
  longint saturations;
  longint protect_events;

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
    trip_delayed = 0;
    protect_event = 0;
    saturations = 0;
    protect_events = 0;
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

  // The gain of the pair that came in the previous cycle is chosen now, with
  // this cycle's protect and configuration. protect_clear acts after the step.
  function dr_pair_t step(dr_pair_t in, dr_txout_cfg_t cfg, bit protect_clear);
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
    trip = cfg.protect_threshold != 0 && window_sum > 16 * longint'(cfg.protect_threshold);

    // Latch one cycle after the trip
    protect_event = trip_delayed && (!protect || protect_clear);
    if (protect_event) protect_events++;
    protect = trip_delayed || (protect && !protect_clear);
    trip_delayed = trip;
    return out;
  endfunction

endclass
