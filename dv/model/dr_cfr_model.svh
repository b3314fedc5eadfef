// Cancellation pulse, 255 taps with the centre at index 127
class dr_cfr_pulse;
  dr_iq_t tap[255];
  bit     valid;

  function dr_iq_t at(int offset);
    if (offset < -127 || offset > 127) return '0;
    return tap[offset+127];
  endfunction
endclass

// Pulse builder, from the shadow carrier settings
class dr_cfr_builder;

  static int prototype[3][128];
  static bit prototype_ready = 0;
  static int table_cos[4096];
  static int table_sin[4096];

  // The prototypes are read from their listing in the specification
  static function bit load_prototypes(string file_name);
    int fd;
    string line;
    int rate;
    int count;
    if (prototype_ready) return 1;
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      $display("dr_cfr_builder: cannot open %s", file_name);
      return 0;
    end
    rate = -1;
    count = 0;
    while (!$feof(fd)) begin
      int values[8];
      int found;
      void'($fgets(line, fd));
      if (line.len() >= 9 && line.substr(0, 8) == "Rate code") begin
        rate = line.substr(10, 10).atoi();
        count = 0;
        continue;
      end
      if (rate < 0 || rate > 2 || count >= 128) continue;
      found = $sscanf(line, "%d %d %d %d %d %d %d %d", values[0], values[1], values[2], values[3],
                      values[4], values[5], values[6], values[7]);
      if (found != 8) continue;
      for (int i = 0; i < 8; i++) prototype[rate][count+i] = values[i];
      count += 8;
    end
    $fclose(fd);
    if (prototype[0][0] != 32767 || prototype[1][0] != 23170 || prototype[2][0] != 16384) begin
      $display("dr_cfr_builder: prototype listing in %s not understood", file_name);
      return 0;
    end
    for (int i = 0; i < 4096; i++) begin
      table_cos[i] = int'($floor(32767.0 * $cos(2.0 * 3.141592653589793 * i / 4096.0) + 0.5));
      table_sin[i] = int'($floor(32767.0 * $sin(2.0 * 3.141592653589793 * i / 4096.0) + 0.5));
    end
    prototype_ready = 1;
    return 1;
  endfunction

  static function dr_cfr_pulse build(dr_duc_cfg_t carriers);
    dr_cfr_pulse pulse;
    longint acc_i[128];
    longint acc_q[128];
    longint denominator;
    pulse = new();
    for (int k = 0; k < 128; k++) begin
      acc_i[k] = 0;
      acc_q[k] = 0;
      for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
        dr_carrier_cfg_t carrier;
        logic [31:0] theta;
        longint a;
        int index;
        carrier = carriers.carrier[c];
        if (!carrier.enable || carrier.rate > DR_RATE_30M72) continue;
        theta = 32'(k) * carrier.nco_step;
        index = int'(theta[31:20]);
        a = dr_model_math::round_shift(longint'(carrier.gain) * prototype[carrier.rate][k], 16);
        acc_i[k] += a * table_cos[index];
        acc_q[k] += a * table_sin[index];
      end
    end
    denominator = acc_i[0];
    pulse.valid = denominator != 0;
    pulse.tap[127] = dr_model_math::make_iq(16384, 0);
    if (!pulse.valid) begin
      for (int k = 1; k < 128; k++) begin
        pulse.tap[127+k] = '0;
        pulse.tap[127-k] = '0;
      end
      return pulse;
    end
    begin
      logic [23:0] y;
      logic [3:0] s;
      bit zero;
      longint half;
      longint reciprocal;
      dr_model_math::rsqrt(32'(denominator), y, s, zero);
      half = longint'(y) >> 8;
      reciprocal = (half * half + 16384) >> 15;
      for (int k = 1; k < 128; k++) begin
        longint ai;
        longint aq;
        longint pi_;
        longint pq;
        ai = dr_model_math::sat16((acc_i[k] <<< (2 * s)) >>> 17);
        aq = dr_model_math::sat16((acc_q[k] <<< (2 * s)) >>> 17);
        pi_ = dr_model_math::sat16(dr_model_math::round_shift(ai * reciprocal, 14));
        pq = dr_model_math::sat16(dr_model_math::round_shift(aq * reciprocal, 14));
        pulse.tap[127+k] = dr_model_math::make_iq(pi_, pq);
        pulse.tap[127-k] = dr_model_math::make_iq(pi_, -pq);
      end
    end
    return pulse;
  endfunction

endclass

// One peak-cancellation stage
class dr_cfr_stage_model;

  // The 264 cycles of dr_cfr split as 119 per stage and 26 in the clipper.
  // Only the total is seen at the ports, but stage 1 swaps banks and drops
  // peaks on its own timeline.
  localparam int unsigned LATENCY = 119;
  localparam int unsigned DROP_DELAY = 48;
  localparam int unsigned RING = 512;
  localparam int unsigned DECIDE_LAG = 17;
  localparam int unsigned GENERATORS = 6;
  localparam int unsigned BUSY_PAIRS = 129;
  localparam int unsigned MAX_HALF_WINDOW = 32;

  typedef struct {
    dr_pair_t    pair;
    longint      power[DR_LANES];
    bit          enabled;
    longint      threshold;
    int unsigned half_window;
    dr_cfr_pulse pulse;
  } entry_t;

  typedef struct {
    longint      sample;
    dr_iq_t      weight;
    bit          window_seq;
    dr_cfr_pulse pulse;
  } generator_t;

  int unsigned index;
  int unsigned generators;
  entry_t      ring[RING];
  longint      next_pair;
  generator_t  active[$];
  longint      free_from[GENERATORS];
  longint      taken_at[GENERATORS];
  longint      dropped;
  longint      assigned;
  longint      corrected;
  longint      edge_peaks;

  // Settings copy and pulse banks
  dr_cfr_cfg_t settings;
  bit          epoch;
  dr_cfr_pulse bank[2];
  bit          bank_valid[2];
  bit          active_bank;
  bit          ready;
  longint      swapped_at;

  // Cycles of dropped[index], counted from the first step after reset
  longint      drop_cycles[$];

  function new(int unsigned stage_index, int unsigned generator_count = GENERATORS);
    index = stage_index;
    generators = generator_count;
    reset();
  endfunction

  function void reset();
    entry_t zero;
    zero.pair = '0;
    zero.power = '{0, 0};
    zero.enabled = 0;
    zero.threshold = 0;
    zero.half_window = 16;
    zero.pulse = null;
    foreach (ring[i]) ring[i] = zero;
    next_pair = 0;
    active.delete();
    foreach (free_from[g]) free_from[g] = -1000;
    foreach (taken_at[g]) taken_at[g] = -1000;
    dropped = 0;
    assigned = 0;
    corrected = 0;
    edge_peaks = 0;
    settings = '0;
    epoch = 0;
    bank = '{null, null};
    bank_valid = '{0, 0};
    active_bank = 0;
    ready = 0;
    swapped_at = -1000;
    drop_cycles.delete();
  endfunction

  // First tap of a build written into bank b
  function void clear_bank(bit b);
    bank_valid[b] = 0;
    ready = 0;
  endfunction

  // Last tap written, the pulse waits for the next epoch
  function void fill_bank(bit b, dr_cfr_pulse pulse);
    bank[b] = pulse;
    bank_valid[b] = pulse.valid;
    ready = 1;
  endfunction

  // A whole build into the idle bank at once, for callers without a build timeline
  function void build_done(dr_cfr_pulse pulse);
    clear_bank(!active_bank);
    fill_bank(!active_bank, pulse);
  endfunction

  function bit pulse_valid();
    return bank_valid[active_bank];
  endfunction

  // True when dropped[index] is high in this cycle. Cycles must be asked in order.
  function bit dropped_in(longint cycle);
    while (drop_cycles.size() > 0 && drop_cycles[0] < cycle) void'(drop_cycles.pop_front());
    return drop_cycles.size() > 0 && drop_cycles[0] == cycle;
  endfunction

  // True when every generator holds the peak of an earlier pair and none is
  // free for the pair decided last, so a peak there would be dropped
  function bit all_busy();
    longint pair_number;
    pair_number = next_pair - 1 - DECIDE_LAG;
    if (generators == 0) return 0;
    for (int g = 0; g < generators; g++)
      if (taken_at[g] >= pair_number || free_from[g] <= pair_number) return 0;
    return 1;
  endfunction

  local function longint power_at(longint sample);
    if (sample < 0) return 0;
    return ring[(sample / 2) % RING].power[sample % 2];
  endfunction

  local function int unsigned window_at(longint sample);
    if (sample < 0) return 16;
    return ring[(sample / 2) % RING].half_window;
  endfunction

  local function bit is_peak(longint n);
    entry_t e;
    longint p;
    e = ring[(n / 2) % RING];
    p = e.power[n % 2];
    if (!e.enabled || p <= e.threshold * e.threshold) return 0;
    for (int d = 1; d <= e.half_window; d++) if (p <= power_at(n - d)) return 0;
    for (int d = 1; d <= MAX_HALF_WINDOW; d++)
      if (d <= window_at(n + d) && p < power_at(n + d)) return 0;
    return 1;
  endfunction

  static function dr_iq_t weight(dr_iq_t x, longint threshold);
    logic [23:0] y;
    logic [3:0] s;
    bit zero;
    longint half;
    longint ratio;
    longint gain;
    dr_model_math::rsqrt(32'(dr_model_math::power(x)), y, s, zero);
    half = longint'(y) >> 8;
    ratio = (threshold * half * (longint'(1) << s)) >> 15;
    gain = 32768 - ratio;
    return dr_model_math::make_iq(dr_model_math::round_shift(longint'(x.i) * gain, 15),
                                  dr_model_math::round_shift(longint'(x.q) * gain, 15));
  endfunction

  local function void decide(longint pair_number);
    for (int lane = 0; lane < DR_LANES; lane++) begin
      longint n;
      int chosen;
      entry_t e;
      n = 2 * pair_number + lane;
      if (!is_peak(n)) continue;
      e = ring[pair_number % RING];
      chosen = -1;
      for (int g = 0; g < generators; g++)
        if (free_from[g] <= pair_number) begin
          chosen = g;
          break;
        end
      if (chosen < 0) begin
        dropped++;
        drop_cycles.push_back(pair_number + DROP_DELAY);
        continue;
      end
      assigned++;
      if (pair_number >= 16 &&
          (ring[(pair_number - 16) % RING].pair.side.window != e.pair.side.window ||
           ring[(pair_number + 16) % RING].pair.side.window != e.pair.side.window))
        edge_peaks++;
      free_from[chosen] = pair_number + BUSY_PAIRS;
      taken_at[chosen] = pair_number;
      active.push_back('{sample: n, weight: weight(e.pair.lane[lane], e.threshold),
                         window_seq: e.pair.side.window_seq, pulse: e.pulse});
    end
  endfunction

  local function dr_pair_t correct(longint pair_number);
    entry_t e;
    dr_pair_t out;
    e = ring[pair_number % RING];
    out = e.pair;
    if (!e.enabled) return out;
    for (int lane = 0; lane < DR_LANES; lane++) begin
      longint m;
      longint sum_i;
      longint sum_q;
      m = 2 * pair_number + lane;
      sum_i = 0;
      sum_q = 0;
      foreach (active[g]) begin
        dr_iq_t p;
        dr_iq_t w;
        if (m - active[g].sample > 127 || active[g].sample - m > 127) continue;
        if (!e.pair.side.window || e.pair.side.window_seq != active[g].window_seq) continue;
        p = active[g].pulse.at(int'(m - active[g].sample));
        w = active[g].weight;
        sum_i += dr_model_math::round_shift(longint'(w.i) * p.i - longint'(w.q) * p.q, 14);
        sum_q += dr_model_math::round_shift(longint'(w.i) * p.q + longint'(w.q) * p.i, 14);
      end
      if (sum_i != 0 || sum_q != 0) corrected++;
      out.lane[lane] = dr_model_math::make_iq(
          dr_model_math::sat16(longint'(e.pair.lane[lane].i) - sum_i),
          dr_model_math::sat16(longint'(e.pair.lane[lane].q) - sum_q));
    end
    return out;
  endfunction

  // One cycle: the pair entering the stage and the active settings
  function dr_pair_t step(dr_pair_t in, dr_cfr_cfg_t cfg);
    entry_t e;
    longint n;
    int unsigned stages;
    dr_pair_t out;

    // Epoch change loads the settings and takes a finished pulse
    if (in.side.epoch != epoch) begin
      epoch = in.side.epoch;
      settings = cfg;
      if (ready) begin
        active_bank = !active_bank;
        ready = 0;
        swapped_at = next_pair;
      end
    end

    stages = (settings.stages == 3) ? 2 : settings.stages;
    e.pair = in;
    for (int lane = 0; lane < DR_LANES; lane++) e.power[lane] = dr_model_math::power(in.lane[lane]);
    e.pulse = bank[active_bank];
    e.enabled = index < stages && bank_valid[active_bank];
    e.threshold = settings.stage[index].threshold;
    e.half_window = settings.stage[index].half_window;
    if (e.half_window < 16) e.half_window = 16;
    if (e.half_window > 32) e.half_window = 32;
    n = next_pair;
    ring[n % RING] = e;
    next_pair++;
    while (drop_cycles.size() > 0 && drop_cycles[0] < n - RING) void'(drop_cycles.pop_front());

    // Peaks of the pair whose look-ahead is complete
    if (n >= DECIDE_LAG) decide(n - DECIDE_LAG);

    // Output of the pair that entered LATENCY cycles ago
    if (n >= LATENCY) begin
      out = correct(n - LATENCY);
      while (active.size() > 0 && active[0].sample < 2 * (n - LATENCY) - 127) void'(active.pop_front());
    end else begin
      out = '0;
    end
    return out;
  endfunction

endclass

// Polar hard clipper
class dr_clip_model;

  localparam int unsigned LATENCY =
      DR_CFR_STAGES * DR_LAT_CFR_STAGE + DR_LAT_CLIP - DR_CFR_STAGES * dr_cfr_stage_model::LATENCY;

  dr_pair_t    delay[$];
  logic [15:0] threshold;
  bit          epoch;

  function new();
    reset();
  endfunction

  function void reset();
    delay.delete();
    repeat (LATENCY) delay.push_back('0);
    threshold = 0;
    epoch = 0;
  endfunction

  // Short reciprocal square root of the clipper, never above 2^30 / sqrt(P')
  static function void reciprocal(input longint p, output longint h, output int s);
    longint normal;
    longint index;
    longint seed;
    longint square;
    longint product;
    longint factor;
    normal = p;
    s = 0;
    while (normal < (longint'(1) << 30)) begin
      normal = normal << 2;
      s++;
    end
    index = normal >> 25;
    seed = longint'($floor($sqrt(real'(longint'(1) << 26) / real'(2 * index + 1))));
    while (seed * seed * (2 * index + 1) > (longint'(1) << 26)) seed--;
    while ((seed + 1) * (seed + 1) * (2 * index + 1) <= (longint'(1) << 26)) seed++;
    square = (seed * seed + 15) >> 4;
    product = ((normal >> 17) + 1) * square;
    factor = 3 * (longint'(1) << 16) - ((product + 8191) >> 13);
    h = (seed * factor) >> 12;
  endfunction

  static function dr_iq_t clip(dr_iq_t x, longint limit);
    longint p;
    int s;
    longint half;
    longint scale;
    longint magnitude_i;
    longint magnitude_q;
    p = dr_model_math::power(x);
    if (limit == 0 || p <= limit * limit) return x;
    reciprocal(p, half, s);
    scale = (limit * half * (longint'(1) << s)) >> 14;
    magnitude_i = ((x.i < 0 ? -longint'(x.i) : longint'(x.i)) * scale) >> 16;
    magnitude_q = ((x.q < 0 ? -longint'(x.q) : longint'(x.q)) * scale) >> 16;
    return dr_model_math::make_iq(x.i < 0 ? -magnitude_i : magnitude_i,
                                  x.q < 0 ? -magnitude_q : magnitude_q);
  endfunction

  function dr_pair_t step(dr_pair_t in, dr_cfr_cfg_t cfg);
    dr_pair_t out;
    if (in.side.epoch != epoch) begin
      epoch = in.side.epoch;
      threshold = cfg.clip_threshold;
    end
    out = in;
    for (int lane = 0; lane < DR_LANES; lane++) out.lane[lane] = clip(in.lane[lane], threshold);
    delay.push_back(out);
    return delay.pop_front();
  endfunction

endclass

// dr_cfr at its ports: both stages, the clipper and the pulse builder, one cycle per step
class dr_cfr_model;

  localparam longint FIRST_WRITE = 33;
  localparam longint LAST_WRITE = 550 - FIRST_WRITE;
  localparam longint DRAIN = 178;

  dr_cfr_stage_model stage[DR_CFR_STAGES];
  dr_clip_model      clipper;
  longint            cycle;

  // Build in progress
  bit                building;
  bit                writing;
  longint            write_from;
  longint            last_write;
  dr_cfr_pulse       pulse;

  // Start and first write of every build since reset. A build restarted
  // before its first write keeps -1.
  longint            build_start_cycle[$];
  longint            first_write_cycle[$];

  function new(int unsigned generators = 6);
    foreach (stage[s]) stage[s] = new(s, generators);
    clipper = new();
    reset();
  endfunction

  function void reset();
    foreach (stage[s]) stage[s].reset();
    clipper.reset();
    cycle = 0;
    building = 0;
    writing = 0;
    write_from = 0;
    last_write = 0;
    pulse = null;
    build_start_cycle.delete();
    first_write_cycle.delete();
  endfunction

  // Inputs of one cycle, outputs as seen in the same cycle. build_busy is
  // also high in a build_start cycle.
  function void step(input dr_pair_t in, input dr_cfr_cfg_t cfg, input dr_duc_cfg_t shadow,
                     input bit build_start, output dr_pair_t out,
                     output logic [DR_CFR_STAGES-1:0] dropped, output bit build_busy,
                     output logic [DR_CFR_STAGES-1:0] pulse_valid);
    bit     ready_before[DR_CFR_STAGES];
    bit     active_before[DR_CFR_STAGES];
    longint swapped_before[DR_CFR_STAGES];
    bit     clear;
    bit     done;
    dr_pair_t pair;

    // Registered outputs
    foreach (stage[s]) pulse_valid[s] = stage[s].pulse_valid();
    build_busy = building || build_start;

    foreach (stage[s]) begin
      ready_before[s] = stage[s].ready;
      active_before[s] = stage[s].active_bank;
      swapped_before[s] = stage[s].swapped_at;
    end

    // Samples
    pair = in;
    foreach (stage[s]) pair = stage[s].step(pair, cfg);
    out = clipper.step(pair, cfg);
    foreach (stage[s]) dropped[s] = stage[s].dropped_in(cycle);

    // Builder, held off the banks that peaks may still read
    clear = 0;
    done = 0;
    if (building && !writing && cycle >= write_from && !(ready_before[1] && !ready_before[0]) &&
        cycle >= swapped_before[0] + DRAIN && cycle >= swapped_before[1] + DRAIN) begin
      writing = 1;
      clear = 1;
      last_write = cycle + LAST_WRITE;
      first_write_cycle[first_write_cycle.size()-1] = cycle;
    end
    if (building && writing && cycle == last_write) done = 1;

    // Start or restart
    if (build_start) begin
      pulse = dr_cfr_builder::build(shadow);
      building = 1;
      writing = 0;
      write_from = cycle + FIRST_WRITE;
      done = 0;
      build_start_cycle.push_back(cycle);
      first_write_cycle.push_back(-1);
    end

    foreach (stage[s]) begin
      if (clear) stage[s].clear_bank(!active_before[s]);
      if (done) stage[s].fill_bank(!active_before[s], pulse);
    end
    if (done) building = 0;
    cycle++;
  endfunction

endclass
