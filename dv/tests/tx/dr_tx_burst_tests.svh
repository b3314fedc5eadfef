// A peak burst that keeps all twelve CFR generators busy at once

// Every path runs one quiet 122.88 MS/s carrier with a burst of impulses
// once a frame. Group A lies between the two thresholds and only stage 1
// takes it. Group B is louder, stage 0 takes it and stage 1 sees it again at
// about the first threshold. Stage 1 still holds group A while stage 0 fills
// with group B, so both stages are full at once, and stage 1 drops the first
// peaks of group B.
class dr_tx_cfr_burst_test extends dr_tx_test_base;

  localparam int unsigned FRAMES = 4;
  localparam int unsigned GENERATORS = 6;
  localparam int unsigned BUSY_PAIRS = 129;
  localparam int unsigned STAGE_LATENCY = 119;
  localparam int unsigned PAIRS_PER_SAMPLE = 3;
  localparam int unsigned NOISE = 32;
  localparam int unsigned WINDOW_PEAKS_MIN = 12;
  localparam int unsigned WINDOW_PEAKS_MAX = 23;

  typedef int unsigned pair_list_t[$];

  dr_rand_tdd   tdd;
  dr_rand_path  path_cfg[$];
  dr_rand_burst burst[DR_MAX_PATHS];

  // Per burst, from the impulse positions alone
  longint       expected_assigned[DR_MAX_PATHS][DR_CFR_STAGES];
  longint       expected_dropped[DR_MAX_PATHS][DR_CFR_STAGES];
  longint       expected_busy[DR_MAX_PATHS];

  // Model counts at the previous frame's check
  longint       assigned_before[DR_MAX_PATHS][DR_CFR_STAGES];
  longint       dropped_before[DR_MAX_PATHS][DR_CFR_STAGES];
  longint       busy_before[DR_MAX_PATHS];

  function new();
    cycle_limit = 120_000;
    minimum_nonzero = 5000;
  endfunction

  // Lowest free generator first. A generator that takes the peak of pair a
  // is busy for the decisions of pairs a + 1 to a + BUSY_PAIRS - 1.
  static function void allocate(pair_list_t pairs, output longint assigned,
                                output longint dropped, output pair_list_t taken[GENERATORS]);
    longint free_from[GENERATORS];
    assigned = 0;
    dropped  = 0;
    foreach (free_from[g]) begin
      free_from[g] = 0;
      taken[g].delete();
    end
    foreach (pairs[k]) begin
      int chosen;
      chosen = -1;
      foreach (free_from[g])
        if (free_from[g] <= pairs[k]) begin
          chosen = g;
          break;
        end
      if (chosen < 0) begin
        dropped++;
        continue;
      end
      assigned++;
      free_from[chosen] = pairs[k] + BUSY_PAIRS;
      taken[chosen].push_back(pairs[k]);
    end
  endfunction

  static function bit busy_at(pair_list_t taken[GENERATORS], longint pair);
    foreach (taken[g]) begin
      bit held;
      held = 0;
      for (int k = 0; k < taken[g].size(); k++)
        if (taken[g][k] < pair && pair < taken[g][k] + BUSY_PAIRS) held = 1;
      if (!held) return 0;
    end
    return 1;
  endfunction

  // Peak pairs counted from the first impulse of group A, each stage on its
  // own timeline, which for stage 1 starts STAGE_LATENCY cycles later
  function void expect_counts(int p);
    pair_list_t first_stage;
    pair_list_t second_stage;
    pair_list_t first_taken[GENERATORS];
    pair_list_t second_taken[GENERATORS];
    int unsigned step;
    int unsigned group_b;
    step = burst[p].spacing * PAIRS_PER_SAMPLE;
    group_b = burst[p].offset * PAIRS_PER_SAMPLE;
    for (int k = 0; k < burst[p].peaks; k++) second_stage.push_back(STAGE_LATENCY + k * step);
    for (int k = 0; k < burst[p].peaks; k++) begin
      first_stage.push_back(group_b + k * step);
      second_stage.push_back(STAGE_LATENCY + group_b + k * step);
    end
    allocate(first_stage, expected_assigned[p][0], expected_dropped[p][0], first_taken);
    allocate(second_stage, expected_assigned[p][1], expected_dropped[p][1], second_taken);

    expected_busy[p] = 0;
    for (longint u = 0; u < second_stage[$] + BUSY_PAIRS; u++)
      if (busy_at(first_taken, u) && busy_at(second_taken, u)) expected_busy[p]++;
    info($sformatf("path %0d: group B %0d pairs after group A, expecting %0d and %0d peaks assigned, %0d and %0d dropped and %0d cycles with every generator busy per burst",
                   p, group_b, expected_assigned[p][0], expected_assigned[p][1],
                   expected_dropped[p][0], expected_dropped[p][1], expected_busy[p]));
  endfunction

  function bit [31:0] noise_sample();
    bit [15:0] i;
    bit [15:0] q;
    i = 16'($signed($urandom_range(2 * NOISE, 0)) - $signed(NOISE));
    q = 16'($signed($urandom_range(2 * NOISE, 0)) - $signed(NOISE));
    return {q, i};
  endfunction

  // A carrier sample whose composite peak has the given magnitude, at a
  // random phase. The impulse response of the half-band and x3 chain peaks
  // at 0.9987.
  function bit [31:0] impulse(int unsigned magnitude, bit [15:0] gain);
    real scaled;
    real angle;
    scaled = real'(magnitude) * 16384.0 / real'(gain);
    angle  = 6.283185307179586 * real'($urandom_range(1023, 0)) / 1024.0;
    return {16'($rtoi(scaled * $sin(angle))), 16'($rtoi(scaled * $cos(angle)))};
  endfunction

  // Group B follows group A by 36 to 42 carrier samples (108 to 126 pairs).
  // Earlier it would lie within a half window of group A. From 43 on its
  // first peak reaches stage 1 no sooner than the first generator there is
  // free again, and stage 1 drops nothing. At 37 a group B peak reaches
  // stage 1 in exactly the pair in which a generator frees, which leaves no
  // margin for a residue that peaks one sample off, so it is left out.
  function void draw_burst(int p);
    burst[p] = new($sformatf("path %0d burst", p));
    burst[p].require(burst[p].randomize() with {
      peaks == GENERATORS;
      spacing == 6;
      offset inside {36, [38 : 42]};
      low_percent inside {[72 : 85]};
      high_percent inside {[125 : 150]};
    });
    burst[p].print();
  endfunction

  // One frame of carrier samples with the burst near its middle
  task fill_burst(int p);
    bit [31:0] values[$];
    dr_rand_path cfg;
    int carrier;
    int unsigned count;
    int unsigned start;
    bit [15:0] gain;
    int unsigned low;
    int unsigned high;
    cfg = path_cfg[p];
    carrier = -1;
    foreach (cfg.carrier_enable[c]) if (cfg.carrier_enable[c]) carrier = c;
    gain = cfg.carriers[carrier].gain;
    low = cfg.threshold[0] * burst[p].low_percent / 100;
    high = cfg.threshold[0] * burst[p].high_percent / 100;

    count = frame_length / PAIRS_PER_SAMPLE;
    start = count / 2 - burst[p].offset;
    repeat (count) values.push_back(noise_sample());
    for (int k = 0; k < burst[p].peaks; k++) begin
      values[start+k*burst[p].spacing] = impulse(low, gain);
      values[start+burst[p].offset+k*burst[p].spacing] = impulse(high, gain);
    end
    env.sources[p][carrier].period = dr_carrier_source::rate_period(DR_RATE_122M88);
    env.sources[p][carrier].set_samples(values);
    expect_counts(p);
  endtask

  // One window per frame around the middle, and a frame of whole carrier
  // samples so that the burst sits at the same place in every frame
  task draw_tdd();
    tdd = new();
    tdd.require(tdd.randomize() with {
      frame_length inside {[6144 : 9216]};
      frame_length % 3 == 0;
      repeats == 1;
      window_enable[0] == 1;
      window_start[0] >= 128;
      window_start[0] * 4 <= frame_length;
      window_stop[0] * 4 >= frame_length * 3;
      window_stop[0] + 128 <= frame_length;
      window_enable[1] == 0;
      window_enable[2] == 0;
      window_enable[3] == 0;
    });
    frame_length = tdd.frame_length;
    apply_tdd(tdd);
  endtask

  // One carrier, the second threshold at 40 to 60 percent of the first, and
  // half windows wide enough that no side lobe of an impulse is a peak
  task draw_path(int p);
    dr_rand_path cfg;
    bit [3:0] enables;
    cfg = new_path_cfg(p);
    cfg.carrier_gain_low  = 16'h2000;
    cfg.carrier_gain_high = 16'h4000;
    enables = 4'b0001 << $urandom_range(3, 0);
    cfg.require(cfg.randomize() with {
      enable == 1;
      carrier_enable == enables;
      foreach (rate[c]) rate[c] == DR_RATE_122M88;
      cfr_stages == 2;
      threshold[0] inside {[6000 : 9000]};
      threshold[1] * 5 >= threshold[0] * 2;
      threshold[1] * 5 <= threshold[0] * 3;
      foreach (half_window[s]) half_window[s] inside {[20 : 32]};
      clip == 0 || clip >= threshold[1];
      dpd_enable == 0;
      sync_enable == 0;
      tx_gain inside {[16'h2000 : 16'h4000]};
      backoff_gain == 16'h1000;
    }, $sformatf("for path %0d", p));
    path_cfg.push_back(cfg);
    apply_path(p, cfg);
  endtask

  // Model counts of one frame against the burst, and the drop counter, which
  // the read clears. Frame 0 has no window, so its burst never reaches CFR.
  task check_frame(int k);
    for (int p = 0; p < env.paths; p++) begin
      dr_path_model path;
      bit burst_frame;
      longint peaks;
      longint busy;
      longint want_busy;
      path = model.path[p];
      burst_frame = k > 0;
      peaks = 0;
      for (int s = 0; s < DR_CFR_STAGES; s++) begin
        bit [31:0] value;
        longint assigned;
        longint dropped;
        longint want_assigned;
        longint want_dropped;
        assigned = path.stage[s].assigned - assigned_before[p][s];
        dropped = path.stage[s].dropped - dropped_before[p][s];
        assigned_before[p][s] = path.stage[s].assigned;
        dropped_before[p][s] = path.stage[s].dropped;
        want_assigned = burst_frame ? expected_assigned[p][s] : 0;
        want_dropped = burst_frame ? expected_dropped[p][s] : 0;
        peaks += assigned + dropped;
        check(assigned == want_assigned && dropped == want_dropped,
              $sformatf("frame %0d path %0d stage %0d: model assigned %0d and dropped %0d peaks, the burst gives %0d and %0d",
                        k, p, s, assigned, dropped, want_assigned, want_dropped));
        if (burst_frame && s == 1)
          check(dropped > 0, $sformatf("frame %0d path %0d: stage 1 dropped no peak", k, p));
        reg_read("CNT_CFR_DROPPED", value, p, s);
        check(longint'(value) == want_dropped,
              $sformatf("frame %0d path %0d: CNT_CFR_DROPPED[%0d] reads %0d, the burst drops %0d",
                        k, p, s, value, want_dropped));
      end

      busy = path.all_busy_cycles - busy_before[p];
      busy_before[p] = path.all_busy_cycles;
      want_busy = burst_frame ? expected_busy[p] : 0;
      check(busy == want_busy,
            $sformatf("frame %0d path %0d: every generator busy for %0d cycles in the model, the burst gives %0d",
                      k, p, busy, want_busy));
      if (!burst_frame) continue;
      check(busy > 0, $sformatf("frame %0d path %0d: never all twelve generators busy", k, p));
      check(peaks >= WINDOW_PEAKS_MIN && peaks <= WINDOW_PEAKS_MAX,
            $sformatf("frame %0d path %0d: %0d peaks in the window, outside %0d to %0d", k, p,
                      peaks, WINDOW_PEAKS_MIN, WINDOW_PEAKS_MAX));
    end
  endtask

  virtual task run();
    draw_tdd();
    for (int p = 0; p < env.paths; p++) begin
      draw_path(p);
      draw_burst(p);
      fill_burst(p);
    end
    write_path_enables(path_cfg);
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    // Counters read late in each frame, long after that frame's burst
    for (int k = 0; k <= FRAMES; k++) begin
      wait_until(strobe_cycle(k) + frame_length * 15 / 16);
      check_frame(k);
    end
    for (int p = 0; p < env.paths; p++) check_path_status(p);
  endtask

endclass
