// Cycle model of the output stage, written from its interface specification

class txout_model;

  localparam int LATENCY = 8;
  localparam int BLOCK = 1024;

  int ramp_table[512];

  // Pairs waiting for their gain cycle
  dr_pair_t entered[longint];

  // Expectations by cycle
  logic [1:0][31:0] expect_dac[longint];
  bit expect_saturation[longint];
  longint expect_power[longint];
  longint expect_peak_power[longint];

  bit protect;
  bit protect_next;
  bit protect_event;
  bit protect_event_next;
  longint pair_power_at[longint];

  longint block_sums[$];
  longint block_sum;
  int block_count;
  longint avg;
  longint avg_update_cycle;
  longint avg_pending;
  longint peak;

  longint cycle;
  int trips;
  longint last_trip;

  function new();
    for (int u = 0; u < 512; u++) begin
      real exact;
      exact = 32768.0 * (1.0 - $cos(3.14159265358979323846 * u / 512.0)) / 2.0;
      ramp_table[u] = int'($floor(exact + 0.5));
    end
    reset();
  endfunction

  function void reset();
    entered.delete();
    expect_dac.delete();
    expect_saturation.delete();
    expect_power.delete();
    expect_peak_power.delete();
    pair_power_at.delete();
    protect = 0;
    protect_event = 0;
    block_sums.delete();
    block_sum = 0;
    block_count = 0;
    avg = 0;
    avg_update_cycle = -1;
    peak = 0;
    cycle = 0;
    last_trip = -1;
  endfunction

  static function int clip16(longint value, ref bit clipped);
    if (value > 32767) begin
      clipped = 1;
      return 32767;
    end
    if (value < -32768) begin
      clipped = 1;
      return -32768;
    end
    return int'(value);
  endfunction

  function int weight(dr_side_t side, int lane);
    int l;
    int j;
    int r;
    int u;
    l = side.ramp_log2;
    if (!(side.ramp inside {DR_RAMP_UP, DR_RAMP_DOWN}) || l < 1 || l > 8) return 32768;
    r = 1 << l;
    j = 2 * side.ramp_step + lane;
    if (side.ramp == DR_RAMP_UP) u = (2 * j + 1) << (8 - l);
    else u = (2 * r - 1 - 2 * j) << (8 - l);
    return ramp_table[u&511];
  endfunction

  // The pair that entered in cycle t meets its gain in cycle t + 1
  function void gain_stage(longint t, dr_txout_cfg_t cfg);
    dr_pair_t p;
    logic [1:0][31:0] dac;
    bit saturated;
    longint power;
    longint peak_power;
    longint g;
    p = entered[t];
    entered.delete(t);
    g = protect ? longint'(cfg.backoff_gain) : longint'(cfg.gain);
    saturated = 0;
    power = 0;
    peak_power = 0;
    for (int lane = 0; lane < 2; lane++) begin
      int gi;
      int gq;
      int ri;
      int rq;
      int w;
      bit clipped;
      clipped = 0;
      gi = clip16((longint'(p.lane[lane].i) * g + 8192) >>> 14, clipped);
      gq = clip16((longint'(p.lane[lane].q) * g + 8192) >>> 14, clipped);
      w = weight(p.side, lane);
      ri = int'((longint'(gi) * w + 16384) >>> 15);
      rq = int'((longint'(gq) * w + 16384) >>> 15);
      if (!p.side.window) begin
        ri = 0;
        rq = 0;
        clipped = 0;
      end
      dac[lane] = {16'(rq), 16'(ri)};
      saturated |= clipped;
      power += longint'(ri) * ri + longint'(rq) * rq;
      if (longint'(ri) * ri + longint'(rq) * rq > peak_power)
        peak_power = longint'(ri) * ri + longint'(rq) * rq;
    end
    expect_dac[t+LATENCY] = dac;
    expect_saturation[t+LATENCY] = saturated;
    expect_power[t+LATENCY] = power;
    expect_peak_power[t+LATENCY] = peak_power;
  endfunction

  function longint power_of(longint c);
    return expect_power.exists(c) ? expect_power[c] : 0;
  endfunction

  function longint peak_of(longint c);
    return expect_peak_power.exists(c) ? expect_peak_power[c] : 0;
  endfunction

  // One cycle with the inputs of that cycle
  function void step(dr_pair_t in, dr_txout_cfg_t cfg, bit protect_clear, bit peak_clear);
    longint p16;
    bit trip;
    bit held;
    longint t;

    entered[cycle] = in;
    if (cycle >= 1) gain_stage(cycle - 1, cfg);

    // The trip of cycle t reaches the latch in cycle t + 1
    t   = cycle - 1;
    p16 = 0;
    for (longint c = t - 7; c <= t; c++) p16 += power_of(c);
    trip = (cfg.protect_threshold != 0) && (p16 > 16 * longint'(cfg.protect_threshold));
    held = protect && !protect_clear;
    protect_next = trip || held;
    protect_event_next = trip && !held;
    if (protect_event_next) begin
      trips++;
      last_trip = t;
    end

    // Peak meter
    if (peak_clear) peak = peak_of(cycle);
    else if (peak_of(cycle) > peak) peak = peak_of(cycle);

    // Average meter, blocks of dac_valid cycles from cycle 1
    if (cycle >= 1) begin
      block_sum += power_of(cycle);
      block_count++;
      if (block_count == BLOCK) begin
        int l;
        longint sum;
        block_sums.push_front(block_sum);
        if (block_sums.size() > 16) void'(block_sums.pop_back());
        block_sum = 0;
        block_count = 0;
        l = (cfg.meter_log2 > 4) ? 4 : int'(cfg.meter_log2);
        sum = 0;
        for (int i = 0; i < (1 << l); i++) begin
          if (i < block_sums.size()) sum += block_sums[i];
        end
        avg_pending = sum >> (11 + l);
        avg_update_cycle = cycle + 18;
      end
    end

    if (expect_power.exists(cycle - 16)) begin
      expect_power.delete(cycle - 16);
      expect_peak_power.delete(cycle - 16);
    end
    cycle++;
    protect = protect_next;
    protect_event = protect_event_next;
    if (cycle == avg_update_cycle) avg = avg_pending;
  endfunction

endclass
