// A path muted by TX_GAIN while the loop runs, on the two-path build

// The muted path, whether the other path adapts meanwhile, and where the
// cut and the return are armed
class dr_rand_mute extends dr_rand_item;
  rand int unsigned path;
  rand bit          other_adapts;
  rand int unsigned cut_delay;
  rand int unsigned return_delay;

  constraint c_mute {
    path < 2;
    cut_delay inside {[0 : 16_000]};
    return_delay inside {[0 : 16_000]};
  }

  function new(string name = "mute");
    super.new(name);
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: path %0d muted, other path %s, cut armed %0d and return %0d cycles late",
        name,
        path,
        other_adapts ? "adapting" : "off",
        cut_delay,
        return_delay
    );
  endfunction
endclass

// One path adapts with a memoryless basis and an observation at 0.6 of the
// amplifier output plus receiver noise. Once it has converged, TX_GAIN is
// committed to zero for three visits' worth of time and then back to
// 0x4000. While the gain is zero no visit of the path may start, G_ref
// reads zero after the rescale, and the sets and PATH_NMSE stay. After the
// return the next capture measures G_ref again, close to the old value,
// the first judgement does not roll back and the path keeps its
// predistortion.
class dr_adapt_mute_test extends dr_adapt_test_base;

  localparam int unsigned CONVERGE_UPDATES = 3;
  localparam int unsigned VISITS_AFTER = 5;
  localparam int unsigned VISITS_MUTED = 3;

  // By the third visit after the return, and at the fifth
  localparam int unsigned RECOVERY_VISITS = 3;
  localparam real RECOVERED_NMSE_DB = -30.0;
  localparam real REF_GAIN_TOLERANCE = 0.10;

  localparam longint VISIT_CYCLES = 400_000;

  // Cycles allowed for the loop to see a newly active TX_GAIN
  localparam longint GAIN_LATENCY = 16;

  // Receiver of the case: 0.6 of the amplifier output, 0.5 LSB rms of
  // noise on I and Q
  localparam real OBSERVATION_GAIN = 0.6;
  localparam real NOISE_LSB = 0.5;

  dr_rand_mute       mute;
  int                other;
  bit          [7:0] adapt_mask;

  // Visits from the phases at the ports of dr_loop, with the path taken
  // from obs_select when the visit leaves phase 1 (-1 if it never does)
  typedef struct {
    longint start;
    longint finish;
    int     path;
  } visit_t;

  visit_t visits[$];

  covergroup cg_mute with function sample (int path, bit other_adapts, int cut_phase);
    cp_path: coverpoint path {bins path[] = {[0 : 1]};}
    cp_other: coverpoint other_adapts;
    cp_cut_phase: coverpoint cut_phase {
      bins idle = {0}; bins settle = {1}; bins engine = {[2 : 6]};
    }
  endgroup

  function new();
    super.new();
    branch_enable = 8'h01;
    orders = 32'h0000_0003;
    sample_delays = 32'h0000_0000;
    bin_delays = 32'h0000_0000;
    length_log2 = 10;
    frame = 4096;
    window_stop = 3584;
    cycle_limit = 3_000_000;
    cg_mute = new();
  endfunction

  virtual task startup();
    super.startup();
    fork
      watch_visits();
    join_none
  endtask

  local task watch_visits();
    int seen;
    seen = 0;
    forever begin
      @(posedge env.sys.clk);
      while (seen < dr_phase_log::changes.size()) begin
        dr_change_t change;
        int previous;
        change   = dr_phase_log::changes[seen];
        previous = seen > 0 ? dr_phase_log::changes[seen-1].value : dr_adapt_map::PHASE_IDLE;
        if (change.value == 1 && previous != 1) begin
          if (visits.size() != 0 && visits[$].finish < 0) visits[$].finish = change.cycle;
          visits.push_back('{start: change.cycle, finish: -1, path: -1});
        end
        if (previous == 1 && change.value != 1 && visits.size() != 0)
          visits[$].path = int'(env.obs.vif.select);
        if (change.value == dr_adapt_map::PHASE_IDLE && visits.size() != 0 && visits[$].finish < 0)
          visits[$].finish = change.cycle;
        seen++;
      end
    end
  endtask

  // Visits of a path that started after a cycle, and how many have ended
  function int visits_after(int p, longint after, bit ended = 0);
    int count;
    count = 0;
    foreach (visits[i])
    if (visits[i].path == p && visits[i].start > after && (!ended || visits[i].finish >= 0))
      count++;
    return count;
  endfunction

  function longint last_finish(int p);
    longint found;
    found = -1;
    foreach (visits[i]) if (visits[i].path == p && visits[i].finish >= 0) found = visits[i].finish;
    return found;
  endfunction

  // Mean time between the starts of the path's last few visits
  function longint visit_period(int p, int count);
    longint starts[$];
    foreach (visits[i]) if (visits[i].path == p) starts.push_back(visits[i].start);
    if (starts.size() < count + 1) return -1;
    return (starts[$] - starts[starts.size()-1-count]) / count;
  endfunction

  // Two carriers on each path of the mask
  task configure_paths(bit [7:0] mask);
    read_stimulus();
    frame_length = frame;
    set_tdd(frame, frame, RAMP_LOG2);
    set_window(0, 1, 0, window_stop);
    reg_write("PATH_ENABLE", 32'(mask));
    for (int p = 0; p < env.paths; p++) begin
      if (!mask[p]) continue;
      for (int c = 0; c < 2; c++) begin
        bit [31:0] samples[$];
        read_carrier(c, samples);
        reg_write("CAR_CFG", 32'((stimulus["gain"] << 16) | (stimulus["rate"] << 1) | 1), p, c);
        reg_write("CAR_NCO", 32'(stimulus[$sformatf("nco%0d", c)]), p, c);
        env.sources[p][c].set_samples(samples);
        env.sources[p][c].period = dr_carrier_source::rate_period(stimulus["rate"]);
        env.sources[p][c].lead   = 4;
      end
      set_path_ctrl(p, 1, 2);
      reg_write("CFR1_CFG", 32'((16 << 16) | stimulus["threshold"]), p);
      reg_write("CFR2_CFG", 32'((16 << 16) | stimulus["threshold"]), p);
      reg_write("CLIP_CFG", 32'(stimulus["clip"]), p);
      set_tx_gain(p, drive_gain);
      reg_write("PROTECT_THRESHOLD", 0, p);
    end
    env.obs.gain = OBSERVATION_GAIN;
    env.obs.noise_rms = NOISE_LSB / 32768.0;
    env.obs.enabled = 1;
  endtask

  task start_paths(bit [7:0] mask);
    arm_commit();
    start_strobes(50);
    wait_until(first_strobe + 2);
    for (int p = 0; p < env.paths; p++)
      if (mask[p]) for (int c = 0; c < 2; c++) env.sources[p][c].start();
    wait_commit_applied(2 * frame);
    obs_recording = 1;
  endtask

  task poll_paths();
    for (int p = 0; p < env.paths; p++) if (adapt_mask[p]) poll_counters(p);
  endtask

  // Commits a new TX_GAIN of the muted path, with the backoff unchanged,
  // and returns the cycle by which it is active
  task commit_gain(bit [15:0] gain, output longint applied);
    set_tx_gain(path, gain);
    arm_commit();
    wait_commit_applied(3 * frame);
    applied = env.sys.cycle;
  endtask

  task read_path(int p, output real nmse_db, output real ref_gain);
    bit [31:0] value;
    path_read(dr_adapt_map::PATH_NMSE, p, value);
    nmse_db = path_nmse_db(value);
    path_read(dr_adapt_map::PATH_REF_GAIN, p, value);
    ref_gain = dr_adapt_map::from_float(value);
  endtask

  task wait_until_visits(int p, longint after, int count, longint max_cycles);
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    while (visits_after(
        p, after, 1
    ) < count && longint'(env.sys.cycle) < deadline) begin
      run_cycles(500);
      poll_paths();
    end
    check(visits_after(p, after, 1) >= count, $sformatf(
          "path %0d: %0d of %0d visits within %0d cycles",
          p,
          visits_after(
              p, after, 1
          ),
          count,
          max_cycles
          ));
  endtask

  virtual task run();
    bit [31:0] nmse_bits;
    bit [31:0] value;
    bit [31:0] muted_gain;
    real nmse_db;
    real ref_gain;
    real converged_gain;
    real first_gain;
    real best_db;
    real nmse_seen[$];
    longint cut;
    longint returned;
    longint mute_start;
    longint mute_end;
    longint period;
    longint iterations_before[DR_MAX_PATHS];
    longint rejects_before[DR_MAX_PATHS];
    longint divergences_before[DR_MAX_PATHS];
    longint events_before[DR_ADAPT_EVENTS];
    int commits_before;
    int cut_phase;

    mute = new();
    mute.require(mute.randomize() with {other_adapts == 1;});
    mute.print();
    path = int'(mute.path);
    other = 1 - path;
    adapt_mask = 8'(1 << path) | (mute.other_adapts ? 8'(1 << other) : 8'd0);
    if (dr_phase_log::probes != 1) begin
      dr_report::error($sformatf("%0d loop phase probes bound, expected one", dr_phase_log::probes
                       ));
      return;
    end

    configure_paths(adapt_mask);
    configure_engine(path);
    if (mute.other_adapts) write_basis(other);
    start_paths(adapt_mask);
    adapt.reference_path = path;
    start_loop(adapt_mask);

    // Identity set, then three updates
    wait_iterations(path, CONVERGE_UPDATES, 3 * VISIT_CYCLES);
    if (iterations[path] < CONVERGE_UPDATES) return;
    read_path(path, nmse_db, converged_gain);
    info($sformatf(
         "path %0d after %0d updates: PATH_NMSE %.2f dB, PATH_REF_GAIN %.4f",
         path,
         iterations[path],
         nmse_db,
         converged_gain
         ));
    check(nmse_db < 10.0 * $log10(nmse_target), $sformatf(
          "path %0d did not converge before the mute, PATH_NMSE %.2f dB", path, nmse_db));
    check(converged_gain > 0.0, "PATH_REF_GAIN is zero after three updates");
    period = visit_period(path, 2);
    check(period > 0, "no visit period of the muted path");
    if (period <= 0) return;
    info($sformatf("path %0d is visited every %0d cycles", path, period));

    // Cut to zero
    run_cycles(mute.cut_delay);
    cut_phase = dr_phase_log::value_at(env.sys.cycle);
    cg_mute.sample(path, mute.other_adapts, cut_phase);
    commit_gain(16'h0000, cut);
    info($sformatf("TX_GAIN of path %0d is zero from cycle %0d", path, cut));

    // The visit under way at the cut ends, and the rescale at the idle
    // point after it makes G_ref zero
    mute_start = -1;
    while (mute_start < 0 && longint'(env.sys.cycle) < cut + VISIT_CYCLES) begin
      bit ended;
      run_cycles(200);
      ended = dr_phase_log::value_at(env.sys.cycle) == dr_adapt_map::PHASE_IDLE ||
          (visits.size() != 0 && visits[$].start > cut);
      path_read(dr_adapt_map::PATH_REF_GAIN, path, value);
      if (ended && value == 0) mute_start = env.sys.cycle;
    end
    check(mute_start >= 0, $sformatf(
          "PATH_REF_GAIN of path %0d still %f %0d cycles after the cut to zero",
          path,
          dr_adapt_map::from_float(
              value
          ),
          VISIT_CYCLES
          ));
    if (mute_start < 0) return;
    poll_paths();
    path_read(dr_adapt_map::PATH_NMSE, path, nmse_bits);
    commits_before = adapt.commit_count(path);
    foreach (iterations_before[p]) begin
      iterations_before[p]  = iterations[p];
      rejects_before[p]     = rejects[p];
      divergences_before[p] = divergences[p];
    end
    events_before = events;

    // Three visits' worth of time with the gain at zero
    mute_end = env.sys.cycle + VISITS_MUTED * period;
    muted_gain = 0;
    while (longint'(env.sys.cycle) < mute_end) begin
      run_cycles(2000);
      poll_paths();
      path_read(dr_adapt_map::PATH_REF_GAIN, path, value);
      if (muted_gain == 0) muted_gain = value;
    end
    check(muted_gain == 0, $sformatf(
          "PATH_REF_GAIN of path %0d read %f while its gain was zero",
          path,
          dr_adapt_map::from_float(
              muted_gain
          )
          ));
    info($sformatf(
         "muted from cycle %0d to %0d: %0d visits of path %0d, %0d of path %0d",
         cut,
         env.sys.cycle,
         visits_after(
             path, cut + GAIN_LATENCY
         ),
         path,
         visits_after(
             other, cut + GAIN_LATENCY
         ),
         other
         ));
    check(visits_after(path, cut + GAIN_LATENCY) == 0, $sformatf(
          "%0d visits of path %0d started while its TX_GAIN was zero",
          visits_after(
              path, cut + GAIN_LATENCY
          ),
          path
          ));
    check(
        iterations[path] == iterations_before[path] && rejects[path] == rejects_before[path] &&
          divergences[path] == divergences_before[path],
        $sformatf(
        "path %0d counted %0d iterations, %0d rejects and %0d divergences while muted",
        path,
        iterations[path] - iterations_before[path],
        rejects[path] - rejects_before[path],
        divergences[path] - divergences_before[path]
        ));
    check(adapt.commit_count(path) == commits_before, $sformatf(
          "path %0d committed %0d sets while muted", path, adapt.commit_count(path) - commits_before
          ));
    path_read(dr_adapt_map::PATH_NMSE, path, value);
    check(value == nmse_bits, $sformatf(
          "PATH_NMSE of path %0d changed from %.2f to %.2f dB while muted",
          path,
          path_nmse_db(
              nmse_bits
          ),
          path_nmse_db(
              value
          )
          ));
    if (mute.other_adapts) begin
      check(iterations[other] - iterations_before[other] >= 2, $sformatf(
            "path %0d made %0d updates while path %0d was muted",
            other,
            iterations[other] - iterations_before[other],
            path
            ));
      path_read(dr_adapt_map::PATH_NMSE, other, value);
      info($sformatf(
           "path %0d: PATH_NMSE %.2f dB, %0d divergences while path %0d was muted",
           other,
           path_nmse_db(
               value
           ),
           divergences[other] - divergences_before[other],
           path
           ));
    end

    // Back to 0x4000 and five visits
    run_cycles(mute.return_delay);
    foreach (iterations_before[p]) divergences_before[p] = divergences[p];
    events_before = events;
    commit_gain(drive_gain, returned);
    info($sformatf("TX_GAIN of path %0d is 0x%04h again from cycle %0d", path, drive_gain, returned
         ));
    first_gain = 0.0;
    best_db = 0.0;
    for (int k = 1; k <= VISITS_AFTER; k++) begin
      wait_until_visits(path, returned, k, VISIT_CYCLES);
      if (visits_after(path, returned, 1) < k) break;
      read_path(path, nmse_db, ref_gain);
      info($sformatf(
           "visit %0d after the return: PATH_NMSE %.2f dB, PATH_REF_GAIN %.4f", k, nmse_db, ref_gain
           ));
      nmse_seen.push_back(nmse_db);
      if (k == 1) begin
        first_gain = ref_gain;
        poll_paths();
        check(divergences[path] == divergences_before[path], $sformatf(
              "the first visit of path %0d after the return rolled back", path));
      end
      if (k == 1 || nmse_db < best_db) best_db = nmse_db;
      if (k == RECOVERY_VISITS)
        check(best_db < RECOVERED_NMSE_DB, $sformatf(
              "PATH_NMSE of path %0d no better than %.2f dB in %0d visits after the return",
              path,
              best_db,
              RECOVERY_VISITS
              ));
    end
    poll_paths();
    check(nmse_seen.size() == VISITS_AFTER, $sformatf(
          "%0d of %0d visits after the return", nmse_seen.size(), VISITS_AFTER));
    if (nmse_seen.size() == VISITS_AFTER)
      check(nmse_seen[$] < RECOVERED_NMSE_DB, $sformatf(
            "PATH_NMSE of path %0d at %.2f dB after %0d visits", path, nmse_seen[$], VISITS_AFTER));
    check(
        first_gain > converged_gain * (1.0 - REF_GAIN_TOLERANCE) &&
          first_gain < converged_gain * (1.0 + REF_GAIN_TOLERANCE),
        $sformatf(
        "PATH_REF_GAIN of path %0d measured as %.4f after the return, %.4f before the mute",
        path,
        first_gain,
        converged_gain
        ));

    // A later rollback is the loop's own judgement of a later update, as
    // on a path that was never muted, so it is only reported
    info($sformatf(
         "path %0d counted %0d divergences in %0d visits after the return",
         path,
         divergences[path] - divergences_before[path],
         nmse_seen.size()
         ));
    check(events[dr_adapt_map::EVENT_IDENTITY] == events_before[dr_adapt_map::EVENT_IDENTITY],
          $sformatf(
          "%0d identity reloads after the return",
          events[dr_adapt_map::EVENT_IDENTITY] - events_before[dr_adapt_map::EVENT_IDENTITY]
          ));
    stop_loop();
  endtask

endclass
