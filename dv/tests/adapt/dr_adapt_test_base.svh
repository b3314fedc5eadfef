// Base of the adaptation tests: four OFDM carriers on the adapting path, the
// amplifier and receiver models on, the actuator model fed from the port

virtual class dr_adapt_test_base extends dr_tx_test_base;

  localparam int unsigned RAMP_LOG2 = 4;

  // Loop settle time after a commit before the set is on the DAC, in cycles
  localparam longint SET_TO_DAC = 64;

  dr_adapt_listener              adapt;
  string                         folder                               = ".";
  longint                        stimulus[string];
  int                            path                                 = 0;

  // One window per frame, open from frame position 0 to window_stop
  longint                        frame                                = 16_384;
  longint                        window_stop                          = 15_872;

  // Transmit drive, TX_GAIN code, and the carrier gain relative to the
  // stimulus setting
  bit               [15:0]       drive_gain                           = 16'h4000;
  int unsigned                   carrier_gain_shift                   = 0;

  // Engine settings
  real                           step_size                            = 1.0;
  real                           rho                                  = 1.0e-6;
  real                           pivot_floor                          = 1.0e-7;
  real                           nmse_margin                          = 2.0;
  real                           nmse_ceiling                         = 0.1;
  real                           nmse_target                          = 3.16e-4;
  int unsigned                   length_log2                          = 13;
  int unsigned                   trigger                              = 256;
  int unsigned                   loop_delay                           = 88;
  bit               [31:0]       power_floor                          = 32'd100_000;
  int unsigned                   retries                              = 3;
  int unsigned                   settle                               = 64;
  int unsigned                   converge_count                       = 2;
  int unsigned                   track_interval                       = 20_000;

  // 32 coefficients: branch k takes u(n - m_k) and r(n - l_k)
  bit               [ 7:0]       branch_enable                        = 8'h3F;
  bit               [31:0]       sample_delays                        = 32'h0010_3210;
  bit               [31:0]       bin_delays                           = 32'h0001_3210;
  bit               [31:0]       orders                               = 32'h0044_4668;

  // Register counters are read-to-clear, so every read adds to these
  longint                        iterations        [   DR_MAX_PATHS];
  longint                        divergences       [   DR_MAX_PATHS];
  longint                        rejects           [   DR_MAX_PATHS];
  longint                        solve_fails       [   DR_MAX_PATHS];
  longint                        events            [DR_ADAPT_EVENTS];
  bit               [31:0]       irq_seen;

  // Observation port as the design saw it
  bit                            obs_recording;
  longint                        obs_start;
  logic             [ 1:0][31:0] obs_words         [              $];
  bit                            obs_valid         [              $];
  int unsigned                   obs_limit                            = 1_500_000;

  function new();
    cycle_limit = 3_000_000;
    foreach (iterations[p]) begin
      iterations[p] = 0;
      divergences[p] = 0;
      rejects[p] = 0;
      solve_fails[p] = 0;
    end
    foreach (events[e]) events[e] = 0;
    irq_seen = 0;
  endfunction

  virtual function dr_tx_listener make_listener();
    adapt = new(model, scoreboard, env.paths);
    return adapt;
  endfunction

  virtual task startup();
    void'($value$plusargs("ADAPT_DIR=%s", folder));
    super.startup();
    model.actuator_from_port = 1;
    dr_dpd_port_pkg::enabled = 1;
    if (dr_dpd_port_pkg::monitors != env.paths)
      dr_report::error($sformatf(
                       "%0d actuator port monitors bound, the build has %0d paths",
                       dr_dpd_port_pkg::monitors,
                       env.paths
                       ));
    fork
      record_observation();
    join_none
  endtask

  virtual function void final_check();
    super.final_check();
    for (int p = 0; p < env.paths; p++)
    info($sformatf(
         "path %0d: actuator port requests %0d, refused %0d, LUT writes %0d, commits %0d",
         p,
         adapt.port_requests[p],
         adapt.port_refusals[p],
         adapt.lut_writes[p],
         adapt.commit_count(
             p
         )
         ));
    check(adapt.port_errors == 0, $sformatf("%0d actuator port errors", adapt.port_errors));
  endfunction

  // Observation port, sampled like every other monitor
  local task record_observation();
    forever begin
      @(posedge env.sys.clk);
      if (!obs_recording) continue;
      if (obs_words.size() == 0) obs_start = env.sys.cycle;
      obs_words.push_back(env.obs.vif.data);
      obs_valid.push_back(env.obs.vif.valid === 1'b1);
      if (obs_words.size() > obs_limit) begin
        void'(obs_words.pop_front());
        void'(obs_valid.pop_front());
        obs_start++;
      end
    end
  endtask

  // Stimulus written by dv/py/cfr.py generate
  function void read_stimulus();
    string key;
    longint value;
    int file;
    file = $fopen({folder, "/setup.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/setup.txt, run dv/py/cfr.py generate first", folder);
    while ($fscanf(file, "%s %d", key, value) == 2) stimulus[key] = value;
    $fclose(file);
    foreach (stimulus[name]) if (name == "") $fatal(1, "%s/setup.txt is malformed", folder);
    if (!stimulus.exists("carriers") || !stimulus.exists("threshold") || !stimulus.exists("clip"))
      $fatal(1, "%s/setup.txt lacks carriers, threshold or clip", folder);
  endfunction

  function void read_carrier(int carrier, output bit [31:0] samples[$]);
    bit [31:0] word;
    string name;
    int file;
    name = $sformatf("%s/carrier%0d.hex", folder, carrier);
    file = $fopen(name, "r");
    if (file == 0) $fatal(1, "cannot open %s", name);
    while ($fscanf(file, "%h", word) == 1) samples.push_back(word);
    $fclose(file);
    if (samples.size() == 0) $fatal(1, "%s holds no samples", name);
  endfunction

  // Four carriers and CFR on one path
  task configure_transmit(int p, bit cfr_on = 1);
    read_stimulus();
    frame_length = frame;
    set_tdd(frame, frame, RAMP_LOG2);
    set_window(0, 1, 0, window_stop);
    reg_write("PATH_ENABLE", 32'(1 << p));
    for (int c = 0; c < stimulus["carriers"]; c++) begin
      bit [31:0] samples[$];
      read_carrier(c, samples);
      reg_write("CAR_CFG",
                32'(((stimulus["gain"] >> carrier_gain_shift) << 16) | (stimulus["rate"] << 1) | 1),
                p, c);
      reg_write("CAR_NCO", 32'(stimulus[$sformatf("nco%0d", c)]), p, c);
      env.sources[p][c].set_samples(samples);
      env.sources[p][c].period = dr_carrier_source::rate_period(stimulus["rate"]);
      env.sources[p][c].lead   = 4;
    end
    set_path_ctrl(p, 1, cfr_on ? 2 : 0);
    reg_write("CFR1_CFG", 32'((16 << 16) | stimulus["threshold"]), p);
    reg_write("CFR2_CFG", 32'((16 << 16) | stimulus["threshold"]), p);
    reg_write("CLIP_CFG", cfr_on ? 32'(stimulus["clip"]) : 32'h7fff, p);
    reg_write("TX_GAIN", {16'h1000, drive_gain}, p);
    reg_write("PROTECT_THRESHOLD", 0, p);
    env.obs.enabled = 1;
  endtask

  // Commits the transmit settings and starts the carriers at the first strobe
  task start_transmit();
    arm_commit();
    start_strobes(50);
    wait_until(first_strobe + 2);
    for (int c = 0; c < env.carriers; c++)
      if (env.sources[path][c].samples.size() != 0) env.sources[path][c].start();
    wait_commit_applied(2 * frame);
    obs_recording = 1;
  endtask

  // Engine settings and the basis of one path
  task configure_engine(int p);
    dr_rand_engine engine;
    bit [1:0] resp;

    engine = draw_engine(p);

    // Without the engine every later wait would run into its time-out
    env.axil.write(dr_adapt_map::ADAPT_STEP, dr_adapt_map::to_float(engine.mu()), resp);
    if (resp != OKAY) begin
      dr_report::error(
          $sformatf("ADAPT_STEP answers %s, the build has no adaptation engine", resp_name(resp)));
      dr_report::finish();
    end
    adapt_write(dr_adapt_map::SOLVE_RHO, dr_adapt_map::to_float(rho));
    adapt_write(dr_adapt_map::SOLVE_FLOOR, dr_adapt_map::to_float(pivot_floor));
    adapt_write(dr_adapt_map::CAP_LENGTH, engine.capture_log2);
    adapt_write(dr_adapt_map::CAP_TRIGGER, engine.trigger_offset);
    adapt_write(dr_adapt_map::CAP_LOOP_DELAY, engine.loop_delay);
    adapt_write(dr_adapt_map::CAP_POWER_FLOOR, engine.power_floor);
    adapt_write(dr_adapt_map::CAP_RETRIES, engine.retries);
    adapt_write(dr_adapt_map::SWITCH_SETTLE, engine.settle);
    adapt_write(dr_adapt_map::NMSE_MARGIN, dr_adapt_map::to_float(engine.nmse_margin()));
    adapt_write(dr_adapt_map::NMSE_CEILING, dr_adapt_map::to_float(engine.nmse_ceiling()));
    adapt_write(dr_adapt_map::NMSE_TARGET, dr_adapt_map::to_float(engine.nmse_target()));
    adapt_write(dr_adapt_map::CONVERGE_COUNT, engine.converge_count);
    adapt_write(dr_adapt_map::TRACK_INTERVAL, engine.track_interval);
    write_engine_basis(p, engine);
    reg_write("IRQ_ENABLE", 32'h00ff_0000 | 32'(1 << p));
  endtask

  // The test's settings, held by inline constraints, so that randomize()
  // also checks them against the legal space of the engine class
  function dr_rand_engine draw_engine(int p);
    dr_rand_engine engine;
    int unsigned mu_value;
    int unsigned target_value;
    int unsigned ceiling_value;
    int unsigned margin_value;
    mu_value = dr_rand_engine::to_ppm(step_size);
    target_value = dr_rand_engine::to_ppb(nmse_target);
    ceiling_value = dr_rand_engine::to_ppb(nmse_ceiling);
    margin_value = dr_rand_engine::to_ppm(nmse_margin);
    engine = new($sformatf("engine for path %0d", p));
    engine.require(engine.randomize() with {
      capture_log2 == length_log2;
      trigger_offset == trigger;
      loop_delay == local::loop_delay;
      power_floor == local::power_floor;
      retries == local::retries;
      settle == local::settle;
      converge_count == local::converge_count;
      track_interval == local::track_interval;
      mu_ppm == mu_value;
      target_ppb == target_value;
      ceiling_ppb == ceiling_value;
      margin_ppm == margin_value;
      branch_enable == local::branch_enable;
      sample_delays == local::sample_delays;
      bin_delays == local::bin_delays;
      orders == local::orders;
    });
    engine.print();
    return engine;
  endfunction

  task write_basis(int p);
    write_engine_basis(p, draw_engine(p));
  endtask

  task write_engine_basis(int p, dr_rand_engine engine);
    adapt_write(dr_adapt_map::path_reg(dr_adapt_map::ADAPT_BRANCH, p), engine.branch_enable);
    adapt_write(dr_adapt_map::path_reg(dr_adapt_map::ADAPT_SAMPLE_DELAY, p), engine.sample_delays);
    adapt_write(dr_adapt_map::path_reg(dr_adapt_map::ADAPT_BIN_DELAY, p), engine.bin_delays);
    adapt_write(dr_adapt_map::path_reg(dr_adapt_map::ADAPT_ORDER, p), engine.orders);
  endtask

  // 16 coefficients and 2,048-sample captures, for the corner cases
  function void small_basis();
    branch_enable = 8'h07;
    sample_delays = 32'h0000_0010;
    bin_delays = 32'h0000_0110;
    orders = 32'h0000_0448;
    length_log2 = 11;
  endfunction

  function int coefficient_count();
    int count;
    count = 0;
    for (int k = 0; k < DR_MAX_BRANCHES; k++) if (branch_enable[k]) count += orders[4*k+:4];
    return count;
  endfunction

  // A random set with a drawn structure, branch 0 alone when single is set
  task load_drawn_set(int p, bit bank, bit single);
    dr_rand_dpd dpd;
    dpd = new($sformatf("path %0d bank %0d structure", p, bank));
    dpd.require(dpd.randomize() with {
      branches != 0;
      single -> branches == 8'h01;
    });
    dpd.print();
    load_random_set(p, bank, dpd.branches, dpd.sample_delays, dpd.bin_delays);
  endtask

  task start_loop(bit [7:0] paths_mask);
    adapt_write(dr_adapt_map::ADAPT_CTRL, {16'd0, paths_mask, 8'd1});
  endtask

  task stop_loop();
    adapt_write(dr_adapt_map::ADAPT_CTRL, 0);
  endtask

  // Engine register access with the response checked
  task adapt_write(bit [17:0] address, bit [31:0] value, bit [1:0] expected = OKAY);
    bit [1:0] resp;
    env.axil.write(address, value, resp);
    if (resp != expected)
      dr_report::error(
          $sformatf(
          "write 0x%05h: response %s, expected %s", address, resp_name(resp), resp_name(expected)));
  endtask

  task adapt_read(input bit [17:0] address, output bit [31:0] value);
    bit [1:0] resp;
    env.axil.read(address, value, resp);
    if (resp != OKAY)
      dr_report::error($sformatf("read 0x%05h: response %s", address, resp_name(resp)));
  endtask

  task path_write(bit [17:0] offset, int p, bit [31:0] value);
    adapt_write(dr_adapt_map::path_reg(offset, p), value);
  endtask

  task path_read(input bit [17:0] offset, input int p, output bit [31:0] value);
    adapt_read(dr_adapt_map::path_reg(offset, p), value);
  endtask

  // Reads every counter of a path and the engine's interrupts, and adds the
  // read-to-clear values to the running totals
  task poll_counters(int p);
    bit [31:0] value;
    path_read(dr_adapt_map::CNT_ITER, p, value);
    iterations[p] += value;
    path_read(dr_adapt_map::CNT_DIVERGE, p, value);
    divergences[p] += value;
    path_read(dr_adapt_map::CNT_CAP_REJECT, p, value);
    rejects[p] += value;
    path_read(dr_adapt_map::CNT_SOLVE_FAIL, p, value);
    solve_fails[p] += value;
    for (int e = 0; e < DR_ADAPT_EVENTS; e++) begin
      adapt_read(dr_adapt_map::CNT_EVENT + 18'(4 * e), value);
      events[e] += value;
    end
    reg_read("IRQ_STATUS", value);
    irq_seen |= value & 32'h00ff_0000;
    if (value[23:16] != 0) reg_write("IRQ_STATUS", value & 32'h00ff_0000);
  endtask

  // Waits until the path has completed count iterations in total
  task wait_iterations(int p, longint count, longint max_cycles);
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    while (iterations[p] < count) begin
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error(
            $sformatf(
            "path %0d: %0d of %0d iterations within %0d cycles", p, iterations[p], count, max_cycles
            ));
        return;
      end
      run_cycles(2000);
      poll_counters(p);
    end
  endtask

  function real path_nmse_db(bit [31:0] bits);
    return dr_adapt_map::to_db(dr_adapt_map::from_float(bits));
  endfunction

  // Start of the next window on the DAC at least margin cycles from now
  function longint next_window_start(longint margin = 0);
    longint start;
    start = first_strobe;
    while (start < longint'(env.sys.cycle) + margin) start += frame;
    return start;
  endfunction

  // Dumps one window interior of the path: amplifier input and output from
  // the receiver model and the actuator input from the reference model
  task dump_window(string tag);
    longint start;
    int commits;
    start = next_window_start(16);
    wait_until(start + SET_TO_DAC);
    commits = adapt.commit_count(path);
    adapt.reference_path = path;
    if (!env.obs.dump_open(path, $sformatf("%s/pa_%s.txt", folder, tag)))
      $fatal(1, "cannot write %s/pa_%s.txt", folder, tag);
    if (!adapt.reference_dump_open($sformatf("%s/ref_%s.txt", folder, tag)))
      $fatal(1, "cannot write %s/ref_%s.txt", folder, tag);
    wait_until(start + window_stop - 4 * SET_TO_DAC);
    env.obs.dump_close(path);
    adapt.reference_dump_close();
    check(adapt.commit_count(path) == commits, $sformatf(
          "a commit on path %0d fell inside the dump %s", path, tag));
  endtask

  // Waits for the loop's next commit on the path, checking every few cycles
  task wait_commit(int p, int count, longint max_cycles);
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    while (adapt.commit_count(
        p
    ) < count) begin
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf(
                         "path %0d: %0d of %0d commits within %0d cycles",
                         p,
                         adapt.commit_count(
                             p
                         ),
                         count,
                         max_cycles
                         ));
        return;
      end
      run_cycles(8);
    end
  endtask

  // First cycle after after with the lock of path p at level, or -1 once
  // max_cycles have passed
  task wait_lock(int p, bit level, longint after, longint max_cycles, output longint cycle);
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    cycle = dr_lock_log::bit_change(p, level, after);
    while (cycle < 0 && longint'(env.sys.cycle) < deadline) begin
      @(posedge env.sys.clk);
      cycle = dr_lock_log::bit_change(p, level, after);
    end
  endtask

  task wait_idle_loop(longint max_cycles);
    bit [31:0] status;
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    do begin
      run_cycles(500);
      adapt_read(dr_adapt_map::ADAPT_STATUS, status);
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf("loop still busy after %0d cycles", max_cycles));
        return;
      end
    end while (status[0]);
  endtask

  // Waits until the loop works on an accepted capture (alignment or later)
  task wait_phase_past_capture(longint max_cycles);
    bit [31:0] status;
    longint deadline;
    deadline = env.sys.cycle + max_cycles;

    // Past the previous update first, then past the capture
    do begin
      run_cycles(50);
      adapt_read(dr_adapt_map::ADAPT_STATUS, status);
    end while (status[6:4] > dr_adapt_map::PHASE_CAPTURE && longint'(env.sys.cycle) <= deadline);
    do begin
      run_cycles(200);
      adapt_read(dr_adapt_map::ADAPT_STATUS, status);
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf("no capture accepted within %0d cycles", max_cycles));
        return;
      end
    end while (status[6:4] <= dr_adapt_map::PHASE_CAPTURE);
  endtask

  // Waits through the solve of the current visit into its update. Clears
  // found if the visit ends without a solve or the solve without an update.
  task wait_update_phase(input longint max_cycles, output bit found);
    bit [31:0] status;
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    found = 0;

    // Into the solve
    do begin
      run_cycles(50);
      adapt_read(dr_adapt_map::ADAPT_STATUS, status);
      if (status[6:4] <= dr_adapt_map::PHASE_CAPTURE || longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf("the visit reached no solve, status 0x%08h", status));
        return;
      end
    end while (status[6:4] != dr_adapt_map::PHASE_SOLVE);

    // Out of it
    do begin
      run_cycles(50);
      adapt_read(dr_adapt_map::ADAPT_STATUS, status);
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf("the solve took more than %0d cycles", max_cycles));
        return;
      end
    end while (status[6:4] == dr_adapt_map::PHASE_SOLVE);
    found = status[6:4] == dr_adapt_map::PHASE_UPDATE;
    check(found, $sformatf("the solve ended without an update, status 0x%08h", status));
  endtask

  // Both capture buffers over AXI4-Lite
  task read_buffers(int unsigned count, output bit [31:0] reference_words[$],
                    output bit [31:0] observation_words[$]);
    dr_axil_item items[$];
    reference_words.delete();
    observation_words.delete();
    for (int n = 0; n < count; n++) begin
      items.push_back(env.axil.post_read(dr_adapt_map::REF_BUFFER + 18'(4 * n)));
      items.push_back(env.axil.post_read(dr_adapt_map::OBS_BUFFER + 18'(4 * n)));
    end
    env.axil.wait_idle();
    for (int n = 0; n < count; n++) begin
      if (items[2*n].resp != OKAY || items[2*n+1].resp != OKAY) begin
        dr_report::error($sformatf(
                         "capture buffer read of sample %0d answered %s and %s",
                         n,
                         resp_name(
                             items[2*n].resp
                         ),
                         resp_name(
                             items[2*n+1].resp
                         )
                         ));
        return;
      end
      reference_words.push_back(items[2*n].data);
      observation_words.push_back(items[2*n+1].data);
    end
  endtask

  // First sample index (2 * cycle + lane) at which words appear in the
  // actuator input record, or -1
  function longint find_reference(const ref bit [31:0] words[$]);
    longint total;
    total = 2 * longint'(adapt.reference.size());
    for (longint s = 0; s + words.size() <= total; s++) begin
      bit found;
      found = 1;
      foreach (words[n]) begin
        dr_pair_t pair;
        longint   index;
        index = s + n;
        pair  = adapt.reference[index/2];
        if (32'(pair.lane[index%2]) != words[n]) begin
          found = 0;
          break;
        end
      end
      if (found) return 2 * adapt.reference_start + s;
    end
    return -1;
  endfunction

  // The same in the observation port record, valid cycles only
  function longint find_observation(const ref bit [31:0] words[$]);
    longint total;
    total = 2 * longint'(obs_words.size());
    for (longint s = 0; s + words.size() <= total; s++) begin
      bit found;
      found = 1;
      foreach (words[n]) begin
        longint index;
        index = s + n;
        if (!obs_valid[index/2] || obs_words[index/2][index%2] != words[n]) begin
          found = 0;
          break;
        end
      end
      if (found) return 2 * obs_start + s;
    end
    return -1;
  endfunction

  // Reads both buffers and finds them in the records. Returns the sample
  // index of the first reference sample, or -1.
  task check_buffers(int unsigned count, output bit [31:0] reference_words[$],
                     output bit [31:0] observation_words[$], output longint reference_at);
    longint observation_at;
    read_buffers(count, reference_words, observation_words);
    reference_at = -1;
    if (reference_words.size() != count) return;
    reference_at   = find_reference(reference_words);
    observation_at = find_observation(observation_words);
    check(reference_at >= 0, "the reference buffer is not a stretch of the actuator input");
    check(observation_at >= 0, "the observation buffer is not a stretch of the observation port");
    if (reference_at < 0 || observation_at < 0) return;
    info($sformatf(
         "capture: reference from sample %0d, observation from sample %0d",
         reference_at,
         observation_at
         ));
    check(observation_at - reference_at == longint'(loop_delay), $sformatf(
          "observation starts %0d samples after the reference, CAP_LOOP_DELAY is %0d",
          observation_at - reference_at,
          loop_delay
          ));
    for (int n = 0; n < count; n++) begin
      dr_pair_t pair;
      pair = adapt.reference_at((reference_at + n) / 2);
      if (!pair.side.window || pair.side.ramp != DR_RAMP_NONE) begin
        dr_report::error($sformatf(
                         "captured reference sample %0d lies outside a window or in a ramp", n));
        break;
      end
    end
  endtask

  // Interrupt bit of an engine event seen since the start
  function bit irq_event(int e);
    return irq_seen[dr_adapt_map::IRQ_ADAPT_SHIFT+e];
  endfunction

endclass
