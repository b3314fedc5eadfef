// Bit-exact model of dr_cfr, written from the CFR section of the interface specification

typedef struct {
  int i;
  int q;
} cfr_iq_t;

typedef cfr_iq_t cfr_pulse_t[255];

typedef struct {
  cfr_pulse_t taps;
  bit         ok;
} cfr_build_t;

// One pair as seen at the dr_cfr input
typedef struct {
  cfr_iq_t     lane[2];
  dr_side_t    side;
  dr_cfr_cfg_t cfg;
} cfr_pair_t;

// A build as the bench started it
typedef struct {
  longint     start;
  cfr_build_t result;
  bit         cancelled;
} cfr_build_event_t;

typedef struct {
  longint cycle;
  int     stage;
} cfr_drop_t;

class dr_cfr_model;

  // Cycles fixed by the specification section Latencies
  int unsigned total_latency = 264;
  int unsigned stage_entry[2] = '{0, 119};
  int unsigned assign_delay = 47;
  int unsigned build_cycles = 551;
  int unsigned clear_delay = 34;
  int unsigned drain_cycles = 177;

  cfr_drop_t drops[$];
  int unsigned peaks[2];
  int unsigned assigned[2];

  // Exact reciprocal square root as defined for dr_rsqrt
  static function void rsqrt(input longint unsigned power, output longint unsigned y,
                             output int shift, output bit zero);
    logic [127:0] normal;
    logic [127:0] trial;
    longint unsigned candidate;
    zero = power == 0;
    y = 64'd1 << 23;
    shift = 0;
    if (zero) return;
    normal = 128'(power);
    while (normal < (128'd1 << 30)) begin
      normal = normal << 2;
      shift++;
    end
    y = 0;
    for (int b = 23; b >= 0; b--) begin
      candidate = y | (64'd1 << b);
      trial = 128'(candidate) * 128'(candidate) * normal;
      if (trial <= (128'd1 << 76)) y = candidate;
    end
  endfunction

  // Short reciprocal square root of the clipper, never above 2^30 / sqrt(P')
  static function void clip_reciprocal(input longint power, output longint half,
                                       output int shift);
    longint normal;
    longint index;
    longint seed;
    longint square;
    longint product;
    longint factor;
    normal = power;
    shift  = 0;
    while (normal < (longint'(1) << 30)) begin
      normal = normal << 2;
      shift++;
    end
    index = normal >> 25;
    seed  = longint'($floor($sqrt(real'(longint'(1) << 26) / real'(2 * index + 1))));
    while (seed * seed * (2 * index + 1) > (longint'(1) << 26)) seed--;
    while ((seed + 1) * (seed + 1) * (2 * index + 1) <= (longint'(1) << 26)) seed++;
    square  = (seed * seed + 15) >> 4;
    product = ((normal >> 17) + 1) * square;
    factor  = 3 * (longint'(1) << 16) - ((product + 8191) >> 13);
    half    = (seed * factor) >> 12;
  endfunction

  static function int sat16(input longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  static function int round_real(input real value);
    if (value >= 0.0) return $rtoi(value + 0.5);
    return -$rtoi(-value + 0.5);
  endfunction

  // Pulse build
  static function cfr_build_t build(input dr_duc_cfg_t shadow, input int unsigned carriers);
    longint acc_i[128];
    longint acc_q[128];
    longint unsigned y;
    longint unsigned y_high;
    longint unsigned reciprocal;
    int shift;
    bit zero;
    cfr_build_t result;
    for (int k = 0; k < 128; k++) begin
      acc_i[k] = 0;
      acc_q[k] = 0;
      for (int c = 0; c < 4; c++) begin
        dr_carrier_cfg_t carrier;
        longint amplitude;
        longint unsigned theta;
        int index;
        int cosine;
        int sine;
        carrier = shadow.carrier[c];
        if (c >= carriers || !carrier.enable || carrier.rate == 2'd3) continue;
        amplitude = (longint'(carrier.gain) * longint'(dr_cfr_tables_pkg::DR_CFR_PROTO[carrier.rate][k])
                     + 32768) >>> 16;
        theta = (longint'(k) * longint'(carrier.nco_step)) & 64'hFFFF_FFFF;
        index = int'(theta >> 20);
        cosine = round_real(32767.0 * $cos(2.0 * 3.14159265358979323846 * index / 4096.0));
        sine = round_real(32767.0 * $sin(2.0 * 3.14159265358979323846 * index / 4096.0));
        acc_i[k] += amplitude * cosine;
        acc_q[k] += amplitude * sine;
      end
    end
    rsqrt(longint'(acc_i[0]), y, shift, zero);
    result.ok = !zero;
    y_high = y >> 8;
    reciprocal = (y_high * y_high + 16384) >> 15;
    result.taps[127] = '{i: 16384, q: 0};
    for (int k = 1; k < 128; k++) begin
      logic signed [127:0] wide;
      int high_i;
      int high_q;
      int tap_i;
      int tap_q;
      wide = 128'(acc_i[k]) <<< (2 * shift);
      high_i = sat16(longint'(wide >>> 17));
      wide = 128'(acc_q[k]) <<< (2 * shift);
      high_q = sat16(longint'(wide >>> 17));
      tap_i = sat16((longint'(high_i) * longint'(reciprocal) + 8192) >>> 14);
      tap_q = sat16((longint'(high_q) * longint'(reciprocal) + 8192) >>> 14);
      result.taps[127+k] = '{i: tap_i, q: tap_q};
      result.taps[127-k] = '{i: tap_i, q: -tap_q};
    end
    return result;
  endfunction

  // Pulse banks of both stages and the builder, replayed cycle by cycle
  typedef struct {
    int active;
    bit ready;
    bit valid[2];
    int content[2];
    bit epoch;
    longint drain_until;
  } banks_t;

  bit pair_valid[2][];
  int pair_content[2][];
  longint release_cycle[];
  // Valid flag of the active bank of each stage after each cycle
  bit valid_after[2][$];

  function void timeline(input cfr_pair_t pairs[], input cfr_build_event_t builds[]);
    banks_t banks[2];
    int current;
    int next_build;
    longint hold_from;
    longint done_at;
    bit released;
    int count;
    count = pairs.size();
    foreach (banks[k]) begin
      banks[k].active = 0;
      banks[k].ready = 0;
      banks[k].valid = '{0, 0};
      banks[k].content = '{-1, -1};
      banks[k].epoch = 0;
      banks[k].drain_until = -1;
      pair_valid[k] = new[count];
      pair_content[k] = new[count];
    end
    release_cycle = new[builds.size()];
    valid_after[0].delete();
    valid_after[1].delete();
    foreach (release_cycle[b]) release_cycle[b] = -1;
    current = -1;
    next_build = 0;
    released = 0;
    hold_from = 0;
    done_at = 0;
    for (longint cycle = 0; cycle < count + stage_entry[1]; cycle++) begin
      banks_t previous[2];
      bit swap[2];
      bit clear;
      bit done;
      previous = banks;

      // Swaps at the stage inputs, decided on the registered flags
      foreach (banks[k]) begin
        longint t;
        t = cycle - stage_entry[k];
        swap[k] = 0;
        if (t < 0 || t >= count) continue;
        swap[k] = pairs[t].side.epoch != previous[k].epoch && previous[k].ready;
        banks[k].epoch = pairs[t].side.epoch;
        if (swap[k]) begin
          banks[k].active = 1 - previous[k].active;
          banks[k].ready = 0;
          banks[k].drain_until = cycle + drain_cycles;
        end
        pair_valid[k][t]   = banks[k].valid[banks[k].active];
        pair_content[k][t] = banks[k].content[banks[k].active];
      end

      // Builder
      clear = 0;
      done  = 0;
      if (current >= 0 && !released && cycle >= hold_from &&
          !(previous[1].ready && !previous[0].ready) && cycle > previous[0].drain_until &&
          cycle > previous[1].drain_until) begin
        released = 1;
        clear = 1;
        release_cycle[current] = cycle;
        done_at = cycle + build_cycles - clear_delay + 1;
      end
      if (current >= 0 && released && cycle == done_at - 1) done = 1;
      if (next_build < builds.size() && builds[next_build].start == cycle) begin
        current = next_build;
        next_build++;
        released = 0;
        hold_from = cycle + clear_delay - 1;
        done = 0;
      end
      foreach (banks[k]) begin
        if (clear) begin
          banks[k].ready = 0;
          banks[k].valid[1-previous[k].active] = 0;
        end
        if (done) begin
          banks[k].ready = 1;
          banks[k].valid[1-previous[k].active] = builds[current].result.ok;
          banks[k].content[1-previous[k].active] = current;
        end
      end
      if (done) current = -1;
      foreach (banks[k]) valid_after[k].push_back(banks[k].valid[banks[k].active]);
    end
  endfunction

  // Runs one stage over the whole record. entry is the cycle the first pair
  // enters the stage, so pair t enters in cycle entry + t.
  function void run_stage(input int stage, input cfr_pair_t pairs[],
                          input cfr_build_event_t builds[], output cfr_pair_t result[]);
    int count;
    int samples;
    longint power[];
    longint threshold_square[];
    int window[];
    bit enabled[];
    int bank_content[];
    bit window_flag[];
    bit window_seq[];
    longint correction_i[];
    longint correction_q[];
    longint busy_until[];
    bit epoch;
    int threshold_copy;
    int window_copy;
    bit active_copy;
    int threshold_of[];

    count = pairs.size();
    samples = 2 * count;
    power = new[samples];
    threshold_square = new[count];
    threshold_of = new[count];
    window = new[count];
    enabled = new[count];
    bank_content = new[count];
    window_flag = new[count];
    window_seq = new[count];
    correction_i = new[samples];
    correction_q = new[samples];
    busy_until = new[CFG_GENERATORS];
    result = new[count];
    epoch = 0;
    threshold_copy = 0;
    window_copy = 16;
    active_copy = 0;
    foreach (busy_until[g]) busy_until[g] = -1000;

    // Settings, banks and enables per pair
    for (int t = 0; t < count; t++) begin
      longint cycle;
      bit change;
      cycle  = stage_entry[stage] + t;
      change = pairs[t].side.epoch != epoch;
      epoch  = pairs[t].side.epoch;
      if (change) begin
        int half;
        threshold_copy = pairs[t].cfg.stage[stage].threshold;
        half = pairs[t].cfg.stage[stage].half_window;
        window_copy = half < 16 ? 16 : (half > 32 ? 32 : half);
        active_copy = pairs[t].cfg.stages > stage;
      end
      threshold_of[t] = threshold_copy;
      threshold_square[t] = longint'(threshold_copy) * longint'(threshold_copy);
      window[t] = window_copy;
      enabled[t] = active_copy && pair_valid[stage][t];
      bank_content[t] = pair_content[stage][t];
      window_flag[t] = pairs[t].side.window;
      window_seq[t] = pairs[t].side.window_seq;
      for (int l = 0; l < 2; l++) begin
        power[2*t+l] = longint'(pairs[t].lane[l].i) * pairs[t].lane[l].i +
            longint'(pairs[t].lane[l].q) * pairs[t].lane[l].q;
      end
    end

    foreach (correction_i[n]) begin
      correction_i[n] = 0;
      correction_q[n] = 0;
    end

    // Peaks in stream order
    for (int n = 0; n < samples; n++) begin
      int t;
      bit peak;
      t = n / 2;
      if (!enabled[t] || power[n] <= threshold_square[t]) continue;
      peak = 1;
      for (int d = 1; d <= window[t] && peak; d++) begin
        if (n - d >= 0 && power[n] <= power[n-d]) peak = 0;
      end
      for (int d = 1; d <= 32 && peak; d++) begin
        if (n + d < samples && d <= window[(n+d)/2] && power[n+d] > power[n]) peak = 0;
      end
      // A verdict needs the 32 samples after the peak
      if (n + 32 >= samples) peak = 0;
      if (!peak) continue;
      peaks[stage]++;
      begin
        longint unsigned y;
        int shift;
        bit zero;
        longint ratio;
        longint gain;
        longint weight_i;
        longint weight_q;
        int chosen;
        int lane;
        cfr_iq_t sample;
        sample = pairs[t].lane[n%2];
        lane   = n % 2;
        rsqrt(power[n], y, shift, zero);
        ratio = (longint'(threshold_of[t]) * longint'(y >> 8) << shift) >>> 15;
        gain = 32768 - ratio;
        weight_i = (longint'(sample.i) * gain + 16384) >>> 15;
        weight_q = (longint'(sample.q) * gain + 16384) >>> 15;
        chosen = -1;
        for (int g = 0; g < CFG_GENERATORS; g++) begin
          if (busy_until[g] <= t) begin
            chosen = g;
            break;
          end
        end
        if (chosen < 0) begin
          drops.push_back('{cycle: stage_entry[stage] + t + assign_delay + 1, stage: stage});
          continue;
        end
        assigned[stage]++;
        busy_until[chosen] = t + 129;
        for (int m = n - 127; m <= n + 127; m++) begin
          int u;
          cfr_iq_t tap;
          if (m < 0 || m >= samples) continue;
          u = m / 2;
          if (!enabled[u] || !window_flag[u] || window_seq[u] != window_seq[t]) continue;
          tap = builds[bank_content[t]].result.taps[m-n+127];
          correction_i[m] += (weight_i * tap.i - weight_q * tap.q + 8192) >>> 14;
          correction_q[m] += (weight_i * tap.q + weight_q * tap.i + 8192) >>> 14;
        end
      end
    end

    for (int t = 0; t < count; t++) begin
      result[t] = pairs[t];
      if (!enabled[t]) continue;
      for (int l = 0; l < 2; l++) begin
        result[t].lane[l].i = sat16(longint'(pairs[t].lane[l].i) - correction_i[2*t+l]);
        result[t].lane[l].q = sat16(longint'(pairs[t].lane[l].q) - correction_q[2*t+l]);
      end
    end
  endfunction

  function void run_clip(input cfr_pair_t pairs[], output cfr_pair_t result[]);
    bit epoch;
    int limit;
    epoch  = 0;
    limit  = 0;
    result = new[pairs.size()];
    foreach (pairs[t]) begin
      if (pairs[t].side.epoch != epoch) limit = pairs[t].cfg.clip_threshold;
      epoch = pairs[t].side.epoch;
      result[t] = pairs[t];
      for (int l = 0; l < 2; l++) begin
        longint power;
        longint half;
        int shift;
        longint scale;
        cfr_iq_t sample;
        sample = pairs[t].lane[l];
        power  = longint'(sample.i) * sample.i + longint'(sample.q) * sample.q;
        if (limit == 0 || power <= longint'(limit) * limit) continue;
        clip_reciprocal(power, half, shift);
        scale = (longint'(limit) * half << shift) >>> 14;
        result[t].lane[l].i = sample.i < 0 ? -int'((longint'(-sample.i) * scale) >>> 16)
                                           : int'((longint'(sample.i) * scale) >>> 16);
        result[t].lane[l].q = sample.q < 0 ? -int'((longint'(-sample.q) * scale) >>> 16)
                                           : int'((longint'(sample.q) * scale) >>> 16);
      end
    end
  endfunction

  // Whole unit: out[t + total_latency] = result[t]
  function void run(input cfr_pair_t pairs[], input cfr_build_event_t builds[],
                    output cfr_pair_t result[]);
    cfr_pair_t first [];
    cfr_pair_t second[];
    drops.delete();
    peaks = '{0, 0};
    assigned = '{0, 0};
    timeline(pairs, builds);
    run_stage(0, pairs, builds, first);
    run_stage(1, first, builds, second);
    run_clip(second, result);
  endfunction

endclass
